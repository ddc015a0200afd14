// READ MODEL
// Each read accepted on s_read gets an id. The expected frame is the slot's frame at the pop:
// payload words, then its metadata word with EPOCH and RETRIES from the pop and RETX set.
int rd_slot[int];
int rd_port[int];
int rd_dest[int];
int rd_pos[int];
logic [255:0] rd_desc[int];
logic [255:0] rd_words[int][$];
int rd_attempts[int];  // first bursts seen by the slave
int rd_failed[int];  // attempts the slave made fail
int rd_fail_burst[int];  // burst of the current attempt that fails, -1 for none
int rd_fail_kind[int];
int rd_burst_index[int];  // bursts of the current attempt seen so far
int rd_bursts_open[int];  // bursts issued and not yet ended by RLAST
int rd_next_offset[int];  // next expected frame beat of the current attempt
int rd_total_beats[int];
bit rd_waited_write[int];  // accepted while the slot's write was open
bit rd_skipped[int];  // passed over on its port, so it must be given up
bit rd_given_up[int];  // given up, its slot held until the report is back
int read_of_slot[int];  // read outstanding on a slot, at most one
int port_expect[4][$];  // reads in pop order per port
int next_read_id = 0;
int pending_read = -1;  // the read on s_read, not yet taken
int read_fail_plan[int];  // by slot: attempts still to fail, set before the pop
int read_fail_kind_plan[int];  // by slot: forced failure kind, -1 for random
int reading_count[32];

// slot state seen by the slave
bit write_open[int];  // descriptor accepted, final OKAY not yet answered
bit write_entering[int];  // payload word taken or descriptor offered, descriptor not yet taken
bit stored_ok[int];  // the slot holds its latest frame

// KNOBS (percent)
int unsigned p_read_start = 0;
int unsigned p_arready = 100;
int unsigned p_rbeat = 100;
int unsigned p_read_err = 0;  // an attempt fails at random
bit force_r_spurious = 1'b0;  // with the bad B of the same-cycle case
int unsigned p_retx_ready = 100;
int unsigned read_latency_low = 2;
int unsigned read_latency_high = 213;  // 0.4 us at 533 MHz
bit budget_mode = 1'b0;  // AW and AR share one beat per cycle
bit ar_first = 1'b0;  // in budget mode, AW waits while an AR is offered or was just taken
bit aw_held = 1'b0;  // in budget mode, AWREADY stays low
int directed_read_slot = -1;
int directed_read_port = -1;
int only_read_port = -1;  // reads for this port only, -1 for every port
bit read_after_reset = 1'b0;
bit read_room_fresh = 1'b0;  // random reads only to ports with room after the last take
int unsigned read_take_cycle = 0;

// READ STATISTICS
int unsigned reads_issued = 0;
int unsigned reads_delivered = 0;
int unsigned reads_dropped = 0;
int unsigned reads_lost_to_reset = 0;
int unsigned read_errors_expected = 0;
int unsigned read_errors_seen = 0;
int unsigned read_bursts = 0;
int unsigned read_split_frames = 0;
int unsigned interleaved_beats = 0;
int unsigned out_of_order_ends = 0;
int unsigned reads_waited_write = 0;
int unsigned first_cycle_reads = 0;
int unsigned port_deliveries[4];
int unsigned failure_kinds[4];
int unsigned aw_bytes = 0;
int unsigned ar_bytes = 0;
int unsigned read_drop_seen = 0;
int unsigned reads_lost_slot = 0;  // ended as no copy without an AR
int unsigned aw_contended_bytes = 0;  // written while a read had a burst left to issue
int unsigned aw_waited_now = 0;  // cycles the AW on the bus has waited for AWREADY
int unsigned aw_wait_longest = 0;

// A read waits for the address channel from its intake until its last burst of the attempt.
function automatic bit reads_waiting();
  foreach (read_of_slot[slot]) begin
    int id = read_of_slot[slot];
    if (id != pending_read && !rd_given_up[id] &&
        (rd_attempts[id] == 0 || rd_next_offset[id] < rd_total_beats[id]))
      return 1'b1;
  end
  return 1'b0;
endfunction

// SLAVE READ BURSTS
typedef struct {
  int          read_id;
  int          axi_id;
  logic [39:0] address;
  int          beats;
  int          sent;
  int unsigned due;
  int          error_beat;  // beat with a bad response, -1 for none
  logic [1:0]  error_resp;
  int          stop_after;  // RLAST on this beat, early or late
  bit          corrupt_meta;
  int          order;
} r_burst_t;
r_burst_t r_bursts[$];
bit slave_id_open[16];
int unsigned ar_order = 0;
int unsigned end_order = 0;
int last_beat_burst = -1;
int unsigned budget_busy = 0;
// A controller that keeps reads in its queue for this long after their AR prefers them.
localparam int AR_FIRST_CYCLES = 32;
int unsigned ar_taken_cycle = 0;

function automatic int page_beats(logic [39:0] address);
  return (4096 - int'(address[11:0])) / 32;
endfunction

function automatic int frame_bursts_from(logic [39:0] address, int beats);
  int first = page_beats(address);
  if (beats <= first) return 1;
  return 1 + (beats - first + 127) / 128;
endfunction

function automatic logic [255:0] expected_desc(logic [255:0] meta, logic [7:0] epoch,
                                               logic [3:0] retries);
  logic [255:0] desc = meta;
  desc[39:32] = epoch;
  desc[195:192] = retries;
  desc[60] = 1'b1;
  return desc;
endfunction

// AR intake and the plan of an attempt, decided at its first burst.
task automatic slave_take_ar(logic [3:0] axi_id, logic [39:0] address, int beats);
  int slot = int'((address - cfg_dram_base) >> cfg_slot_size_log2);
  int offset = int'((address - slot_base(slot)) >> 5);
  int read_id;
  int expected_beats;
  r_burst_t burst;
  if (slave_id_open[axi_id]) fail($sformatf("ARID %0d reused before its RLAST", axi_id));
  if (!read_of_slot.exists(slot)) begin
    fail($sformatf("read of slot %0d with no read outstanding", slot));
    return;
  end
  read_id = read_of_slot[slot];
  if (write_lost.exists(slot)) begin
    fail($sformatf("read of slot %0d, whose write was given up", slot));
  end
  if (write_open.exists(slot) && write_open[slot]) begin
    fail($sformatf("read of slot %0d before its write completed", slot));
  end
  if (write_entering.exists(slot) && write_entering[slot]) begin
    fail($sformatf("read of slot %0d while its frame is still entering the write buffer", slot));
  end
  if (offset == 0) begin
    int bursts = frame_bursts_from(address, rd_total_beats[read_id]);
    if (rd_bursts_open[read_id] != 0) begin
      fail($sformatf("slot %0d read again while %0d bursts are open", slot,
                     rd_bursts_open[read_id]));
    end
    if (rd_next_offset[read_id] != 0 && rd_next_offset[read_id] != rd_total_beats[read_id]) begin
      fail($sformatf("slot %0d read again after a partial attempt", slot));
    end
    rd_attempts[read_id]++;
    if (rd_attempts[read_id] > ATTEMPTS) fail($sformatf("slot %0d read %0d times", slot,
                                                         rd_attempts[read_id]));
    rd_burst_index[read_id] = 0;
    rd_fail_burst[read_id] = -1;
    if ((read_fail_plan.exists(slot) && read_fail_plan[slot] != 0) ||
        $urandom_range(99) < p_read_err) begin
      if (read_fail_plan.exists(slot) && read_fail_plan[slot] > 0) read_fail_plan[slot]--;
      rd_fail_burst[read_id] = $urandom_range(bursts - 1);
      rd_fail_kind[read_id] = (read_fail_kind_plan.exists(slot) && read_fail_kind_plan[slot] >= 0)
          ? read_fail_kind_plan[slot] : $urandom_range(3);
      rd_failed[read_id]++;
      read_errors_expected++;
    end
    rd_next_offset[read_id] = 0;
  end
  if (offset != rd_next_offset[read_id]) begin
    fail($sformatf("slot %0d burst at beat %0d, expected beat %0d", slot, offset,
                   rd_next_offset[read_id]));
  end
  expected_beats = rd_total_beats[read_id] - offset;
  if (expected_beats > page_beats(address)) expected_beats = page_beats(address);
  if (beats != expected_beats) begin
    fail($sformatf("slot %0d burst at beat %0d of %0d beats, expected %0d", slot, offset, beats,
                   expected_beats));
  end
  rd_next_offset[read_id] = offset + beats;
  if (offset == 0 && beats != rd_total_beats[read_id]) read_split_frames++;
  burst.read_id = read_id;
  burst.axi_id = int'(axi_id);
  burst.address = address;
  burst.beats = beats;
  burst.sent = 0;
  burst.due = cycle + $urandom_range(read_latency_high, read_latency_low);
  burst.error_beat = -1;
  burst.error_resp = OKAY;
  burst.stop_after = beats - 1;
  burst.corrupt_meta = 1'b0;
  burst.order = ar_order++;
  if (rd_fail_burst[read_id] == rd_burst_index[read_id]) begin
    int kind = rd_fail_kind[read_id];
    if (kind == 3 && offset != 0) kind = 0;
    if (kind == 1 && beats < 2) kind = 2;
    failure_kinds[kind]++;
    case (kind)
      0: begin
        burst.error_beat = $urandom_range(beats - 1);
        case ($urandom_range(2))
          0: burst.error_resp = SLVERR;
          1: burst.error_resp = DECERR;
          default: burst.error_resp = EXOKAY;
        endcase
      end
      1: burst.stop_after = $urandom_range(beats - 2);
      2: burst.stop_after = beats - 1 + $urandom_range(3, 1);
      default: burst.corrupt_meta = 1'b1;
    endcase
  end
  rd_burst_index[read_id]++;
  rd_bursts_open[read_id]++;
  slave_id_open[axi_id] = 1'b1;
  r_bursts.push_back(burst);
  read_bursts++;
endtask

// One R beat a cycle, from any burst that is due, so bursts interleave and end out of order.
task automatic slave_read_cycle();
  int candidates[$];
  bit spurious_now = 1'b0;
  if (m_axi_arvalid && m_axi_arready) begin
    slave_take_ar(m_axi_arid, m_axi_araddr, int'(m_axi_arlen) + 1);
    ar_bytes += (int'(m_axi_arlen) + 1) * 32;
    ar_taken_cycle = cycle;
  end
  if (m_axi_awvalid && m_axi_awready) begin
    aw_bytes += (int'(m_axi_awlen) + 1) * 32;
    if (reads_waiting()) aw_contended_bytes += (int'(m_axi_awlen) + 1) * 32;
  end
  if (m_axi_rvalid && m_axi_rready && r_spurious) unexpected_expected++;
  if (m_axi_awvalid && !m_axi_awready) aw_waited_now++;
  else aw_waited_now = 0;
  if (aw_waited_now > aw_wait_longest) aw_wait_longest = aw_waited_now;

  m_axi_rvalid <= 1'b0;
  r_spurious   <= 1'b0;
  foreach (r_bursts[index]) if (r_bursts[index].due <= cycle) candidates.push_back(index);
  if (force_r_spurious || $urandom_range(99) < p_read_beat) begin
    int free_ids[$];
    force_r_spurious = 1'b0;
    for (int id = 0; id < 16; id++) if (!slave_id_open[id]) free_ids.push_back(id);
    if (free_ids.size() > 0) begin
      // no AR is taken in this cycle, so the ID stays without a burst when the beat lands
      spurious_now = 1'b1;
      m_axi_rvalid <= 1'b1;
      m_axi_rid    <= 4'(free_ids[$urandom_range(free_ids.size() - 1)]);
      m_axi_rdata  <= {8{$urandom}};
      m_axi_rresp  <= OKAY;
      m_axi_rlast  <= 1'($urandom);
      r_spurious   <= 1'b1;
    end
  end
  if (!spurious_now && candidates.size() > 0 && $urandom_range(99) < p_rbeat) begin
    int index = candidates[$urandom_range(candidates.size() - 1)];
    r_burst_t burst = r_bursts[index];
    int read_id = burst.read_id;
    int beat = burst.sent;
    logic [34:0] word = 35'((burst.address >> 5) + beat);
    logic [255:0] data;
    bit last = beat == burst.stop_after;
    data = shadow.exists(word) ? shadow[word] : {8{$urandom}};
    if (beat >= burst.beats) data = {8{$urandom}};
    if (burst.corrupt_meta && beat == 0) begin
      case ($urandom_range(2))
        0: data[31:0] = data[31:0] ^ (32'd1 << $urandom_range(31));
        1: data[44:40] = data[44:40] ^ (5'd1 << $urandom_range(4));
        default: data[173:160] = data[173:160] ^ (14'd1 << $urandom_range(13));
      endcase
    end
    if (last_beat_burst >= 0 && last_beat_burst != burst.order) interleaved_beats++;
    last_beat_burst = last ? -1 : burst.order;
    m_axi_rvalid <= 1'b1;
    m_axi_rid    <= 4'(burst.axi_id);
    m_axi_rdata  <= data;
    m_axi_rresp  <= (beat == burst.error_beat) ? burst.error_resp : OKAY;
    m_axi_rlast  <= last;
    r_bursts[index].sent++;
    if (last) begin
      foreach (r_bursts[other]) if (r_bursts[other].order < burst.order) out_of_order_ends++;
      slave_id_open[burst.axi_id] = 1'b0;
      rd_bursts_open[read_id]--;
      r_bursts.delete(index);
    end
  end

  // address channels, one beat of budget per cycle in budget mode
  if (budget_mode) begin
    if ((m_axi_arvalid && m_axi_arready) || (m_axi_awvalid && m_axi_awready)) begin
      budget_busy = (m_axi_arvalid && m_axi_arready) ? int'(m_axi_arlen) + 1 :
          int'(m_axi_awlen) + 1;
    end
    if (budget_busy > 0) budget_busy--;
    m_axi_arready <= budget_busy == 0 && !spurious_now;
    m_axi_awready <= budget_busy == 0 && !aw_held && !(ar_first && (m_axi_arvalid ||
        cycle - ar_taken_cycle < AR_FIRST_CYCLES));
  end else begin
    m_axi_arready <= $urandom_range(99) < p_arready && !spurious_now;
  end
endtask

// READ SOURCE
int pending_port_room_seen = 0;

function automatic bit readable(int slot);
  return stored_ok.exists(slot) && stored_ok[slot] && !(in_flight.exists(slot) && in_flight[slot])
      && !read_of_slot.exists(slot);
endfunction

task automatic drive_read(int slot, int port);
  logic [255:0] meta = frame_words[slot][0];
  int id = next_read_id++;
  logic [7:0] epoch = 8'($urandom);
  logic [3:0] retries = 4'($urandom);
  rd_slot[id] = slot;
  rd_port[id] = port;
  rd_dest[id] = int'(meta[44:40]);
  rd_pos[id] = int'(meta[189:176]);
  rd_desc[id] = expected_desc(meta, epoch, retries);
  rd_words[id] = {};
  for (int word = 1; word < frame_words[slot].size(); word++) begin
    rd_words[id].push_back(frame_words[slot][word]);
  end
  rd_total_beats[id] = frame_words[slot].size();
  rd_attempts[id] = 0;
  rd_failed[id] = 0;
  rd_bursts_open[id] = 0;
  rd_next_offset[id] = 0;
  rd_skipped[id] = 1'b0;
  rd_given_up[id] = 1'b0;
  rd_waited_write[id] = (write_open.exists(slot) && write_open[slot]) ||
      (write_entering.exists(slot) && write_entering[slot]);
  read_of_slot[slot] = id;
  pending_read = id;
  s_read_valid   <= 1'b1;
  s_read_port    <= 2'(port);
  s_read_slot    <= 14'(slot);
  s_read_dest    <= meta[44:40];
  s_read_seq     <= meta[31:0];
  s_read_length  <= meta[77:64];
  s_read_epoch   <= epoch;
  s_read_pos     <= meta[189:176];
  s_read_retries <= retries;
endtask

task automatic read_source_cycle(bit first_cycle);
  if (s_read_valid && s_read_ready) begin
    int id = pending_read;
    port_expect[rd_port[id]].push_back(id);
    reading_count[rd_dest[id]]++;
    reads_issued++;
    if (rd_waited_write[id]) reads_waited_write++;
    if (read_after_reset) first_cycle_reads++;
    pending_read = -1;
    read_take_cycle = cycle;
    s_read_valid <= 1'b0;
  end else if (s_read_valid) begin
    if (read_after_reset) fail("a read in the first cycle after reset was not taken");
    return;
  end
  read_after_reset = 1'b0;
  if (first_cycle) begin
    int candidates[$];
    foreach (stored_ok[slot]) if (readable(slot)) candidates.push_back(slot);
    if (candidates.size() > 0) begin
      read_after_reset = 1'b1;
      drive_read(candidates[$urandom_range(candidates.size() - 1)], $urandom_range(3));
    end
    return;
  end
  if (directed_read_slot >= 0) begin
    int slot = directed_read_slot;
    if (m_retx_room[directed_read_port] && !read_of_slot.exists(slot)) begin
      directed_read_slot = -1;
      drive_read(slot, directed_read_port);
    end
    return;
  end
  if ($urandom_range(99) < p_read_start) begin
    int port = (only_read_port >= 0) ? only_read_port : $urandom_range(3);
    int candidates[$];
    if (read_room_fresh) begin
      // the room seen in the cycle after a take does not count that take yet
      int ports[$];
      if (cycle - read_take_cycle < 2) return;
      for (int other = 0; other < 4; other++) if (m_retx_room[other]) ports.push_back(other);
      if (ports.size() == 0) return;
      port = ports[$urandom_range(ports.size() - 1)];
    end
    if (!m_retx_room[port]) return;
    foreach (stored_ok[slot]) if (readable(slot)) candidates.push_back(slot);
    if (candidates.size() == 0) return;
    drive_read(candidates[$urandom_range(candidates.size() - 1)], port);
  end
endtask

// RETRANSMIT QUEUE CONSUMERS
// Like the builder: a descriptor first, then the payload words of that frame.
int consumer_read[4] = '{-1, -1, -1, -1};
int consumer_word[4];
// Port 0 can drain at 25 Gb/s of wire bytes, in thousandths of a byte per 533 MHz cycle.
localparam int LINE_RATE_MILLIBYTES = 5859;
localparam int WIRE_OVERHEAD = 98;
bit rate_limited = 1'b0;
int rate_busy = 0;  // cycles left of the frame on the wire
int unsigned rate_starved = 0;  // cycles with credit for a frame and no descriptor offered
int unsigned rate_frames = 0;

task automatic finish_read(int id);
  reading_count[rd_dest[id]]--;
  read_of_slot.delete(rd_slot[id]);
endtask

task automatic consumer_cycle();
  for (int port = 0; port < 4; port++) begin
    if (m_retx_desc_valid[port] && m_retx_desc_ready[port]) begin
      logic [255:0] desc = m_retx_desc[port*256+:256];
      int found = -1;
      while (port_expect[port].size() > 0) begin
        int id = port_expect[port].pop_front();
        if (rd_desc[id] === desc) begin
          found = id;
          break;
        end
        rd_skipped[id] = 1'b1;
      end
      if (found < 0) begin
        fail($sformatf("port %0d descriptor for slot %0d matches no read", port, desc[173:160]));
      end else begin
        if (rd_failed[found] >= ATTEMPTS || rd_attempts[found] != rd_failed[found] + 1) begin
          fail($sformatf("slot %0d delivered after %0d reads, %0d failed", rd_slot[found],
                         rd_attempts[found], rd_failed[found]));
        end
        consumer_read[port] = found;
        consumer_word[port] = 0;
        finish_read(found);
      end
    end
    if (m_retx_data_valid[port] && m_retx_data_ready[port]) begin
      int id = consumer_read[port];
      if (id < 0 || consumer_word[port] >= rd_words[id].size()) begin
        fail($sformatf("port %0d payload word with no frame open", port));
      end else begin
        int word = consumer_word[port];
        bit last = word == rd_words[id].size() - 1;
        if (m_retx_data[port*256+:256] !== rd_words[id][word] || m_retx_data_last[port] != last)
        begin
          fail($sformatf("port %0d slot %0d word %0d wrong (last %0b)", port, rd_slot[id], word,
                         m_retx_data_last[port]));
        end
        consumer_word[port]++;
      end
    end
    if (consumer_read[port] >= 0 && consumer_word[port] == rd_words[consumer_read[port]].size())
    begin
      reads_delivered++;
      port_deliveries[port]++;
      consumer_read[port] = -1;
    end
    if (port == 0 && rate_limited) begin
      // the link is busy for the frame's wire time from the take of its descriptor
      if (m_retx_desc_valid[0] && m_retx_desc_ready[0]) begin
        rate_busy = (int'(m_retx_desc[77:64]) + WIRE_OVERHEAD) * 1000 / LINE_RATE_MILLIBYTES;
        rate_frames++;
      end
      if (rate_busy > 0) rate_busy--;
      if (rate_busy == 0 && consumer_read[0] < 0 && !m_retx_desc_valid[0]) rate_starved++;
      m_retx_desc_ready[0] <= consumer_read[0] < 0 && rate_busy <= 1;
      m_retx_data_ready[0] <= consumer_read[0] >= 0;
    end else begin
      m_retx_desc_ready[port] <= consumer_read[port] < 0 && $urandom_range(99) < p_retx_ready;
      m_retx_data_ready[port] <= consumer_read[port] >= 0 && $urandom_range(99) < p_retx_ready;
    end
  end
endtask

// READ RESULTS
// dest_reading reflects the reads accepted up to two edges back, so it is compared before
// this cycle's events are applied.
task automatic read_result_cycle();
  for (int dest = 0; dest < 32; dest++) begin
    if (m_dest_reading[dest] != (reading_count[dest] > 0)) begin
      fail($sformatf("m_dest_reading[%0d] %0b with %0d reads", dest, m_dest_reading[dest],
                     reading_count[dest]));
    end
  end
  if (m_err_read) read_errors_seen++;
  if (read_giveup_seen) begin
    int slot = read_giveup_slot;
    read_drop_seen++;
    if (!m_err_read_fail) fail("read given up without the read fail event");
    if (!read_of_slot.exists(slot)) begin
      fail($sformatf("read give-up of slot %0d with no read outstanding", slot));
    end else begin
      int id = read_of_slot[slot];
      if (write_lost.exists(slot)) begin
        // a read of a slot without a copy ends before any AR and is not a read error
        if (rd_attempts[id] != 0) fail($sformatf("slot %0d without a copy was read", slot));
        reads_lost_slot++;
      end else begin
        if (rd_failed[id] != ATTEMPTS || rd_attempts[id] != ATTEMPTS) begin
          fail($sformatf("slot %0d given up after %0d reads, %0d failed", slot, rd_attempts[id],
                         rd_failed[id]));
        end
        if (!m_err_read) fail("read give-up without a read error event");
      end
      expect_nocopy(slot, rd_dest[id], rd_pos[id], 1'b0);
      for (int port = 0; port < 4; port++) begin
        for (int position = 0; position < port_expect[port].size(); position++) begin
          if (port_expect[port][position] == id) begin
            port_expect[port].delete(position);
            break;
          end
        end
      end
      reads_dropped++;
      rd_given_up[id] = 1'b1;
      reading_count[rd_dest[id]]--;
    end
  end else if (m_err_read_fail) begin
    fail("read fail event without a give-up");
  end
  // the read reference drops only after the report has come back
  if (m_read_drop_valid) begin
    int slot = int'(m_read_drop_slot);
    if (!returned_read.exists(slot)) begin
      fail($sformatf("read reference of slot %0d dropped before its report was returned", slot));
    end else begin
      if (--returned_read[slot] == 0) returned_read.delete(slot);
      if (!read_of_slot.exists(slot) || !rd_given_up[read_of_slot[slot]])
        fail($sformatf("read drop of slot %0d with no read given up", slot));
      else read_of_slot.delete(slot);
    end
  end
  consumer_cycle();
endtask

task automatic read_model_reset();
  foreach (read_of_slot[slot]) if (!rd_given_up[read_of_slot[slot]]) reads_lost_to_reset++;
  read_of_slot.delete();
  for (int port = 0; port < 4; port++) port_expect[port].delete();
  r_bursts.delete();
  foreach (slave_id_open[id]) slave_id_open[id] = 1'b0;
  foreach (reading_count[dest]) reading_count[dest] = 0;
  foreach (consumer_read[port]) consumer_read[port] = -1;
  read_errors_expected = read_errors_seen;
  pending_read = -1;
  last_beat_burst = -1;
  budget_busy = 0;
  directed_read_slot = -1;
  foreach (write_open[slot]) write_open[slot] = 1'b0;
  foreach (write_entering[slot]) write_entering[slot] = 1'b0;
endtask

task automatic read_settle(int limit);
  int waited = 0;
  p_read_start = 0;
  while ((read_of_slot.size() != 0 || r_bursts.size() != 0 || s_read_valid ||
          consumer_read[0] >= 0 || consumer_read[1] >= 0 || consumer_read[2] >= 0 ||
          consumer_read[3] >= 0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (read_of_slot.size() != 0) begin
    fail($sformatf("%0d reads never delivered or given up", read_of_slot.size()));
  end
  foreach (rd_skipped[id]) begin
    if (rd_skipped[id] && rd_failed[id] != ATTEMPTS) begin
      fail($sformatf("slot %0d passed over on port %0d and never given up", rd_slot[id],
                     rd_port[id]));
    end
  end
  rd_skipped.delete();
endtask

task automatic read_check_counts();
  if (read_errors_seen != read_errors_expected) begin
    fail($sformatf("%0d read error events for %0d failed read attempts", read_errors_seen,
                   read_errors_expected));
  end
endtask
