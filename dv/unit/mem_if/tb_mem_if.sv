// Test of bru_mem_if writes, retransmission reads and their arbitration against an AXI4 slave model.
module tb_mem_if;

  localparam int WBUF_WORDS = 1024;
  localparam int WBUF_FRAMES = 32;
  localparam int MAX_PAYLOAD_WORDS = 280;
  localparam int SLOTS_USED = 160;  // slots cycled through by the frame source
  localparam int ATTEMPTS = 4;  // first write and three retries
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] EXOKAY = 2'b01;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  logic          clk = 1'b0;
  logic          rst = 1'b1;

  logic [  39:0] cfg_dram_base;
  logic [   3:0] cfg_slot_size_log2;
  logic [  15:0] cfg_mem_write_weight;
  logic [  15:0] cfg_mem_read_weight;
  logic          s_frame_data_valid;
  logic          s_frame_data_ready;
  logic [ 255:0] s_frame_data;
  logic          s_frame_data_last;
  logic          s_frame_desc_valid;
  logic          s_frame_desc_ready;
  logic [ 255:0] s_frame_desc;
  logic          m_wbuf_room;
  logic          m_write_done_valid;
  logic [  13:0] m_write_done_slot;
  logic          m_write_done_nocopy;
  logic          m_nocopy_valid;
  logic          m_nocopy_ready;
  logic [   4:0] m_nocopy_dest;
  logic [  13:0] m_nocopy_pos;
  logic [  13:0] m_nocopy_slot;
  logic          m_nocopy_write;
  logic          s_nocopy_taken_valid;
  logic [  13:0] s_nocopy_taken_slot;
  logic          s_nocopy_taken_write;
  logic          m_err_read_fail;
  logic          m_read_drop_valid;
  logic [  13:0] m_read_drop_slot;
  logic          s_read_valid;
  logic          s_read_ready;
  logic [   1:0] s_read_port;
  logic [  13:0] s_read_slot;
  logic [   4:0] s_read_dest;
  logic [  31:0] s_read_seq;
  logic [  13:0] s_read_length;
  logic [   7:0] s_read_epoch;
  logic [  13:0] s_read_pos;
  logic [   3:0] s_read_retries;
  logic [   3:0] m_retx_room;
  logic [   3:0] m_retx_desc_valid;
  logic [   3:0] m_retx_desc_ready;
  logic [1023:0] m_retx_desc;
  logic [   3:0] m_retx_data_valid;
  logic [   3:0] m_retx_data_ready;
  logic [1023:0] m_retx_data;
  logic [   3:0] m_retx_data_last;
  logic [  31:0] m_dest_reading;
  logic [   3:0] m_axi_awid;
  logic [  39:0] m_axi_awaddr;
  logic [   7:0] m_axi_awlen;
  logic [   2:0] m_axi_awsize;
  logic [   1:0] m_axi_awburst;
  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic [ 255:0] m_axi_wdata;
  logic [  31:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic [   3:0] m_axi_bid;
  logic [   1:0] m_axi_bresp;
  logic          m_axi_bvalid;
  logic          m_axi_bready;
  logic [   3:0] m_axi_arid;
  logic [  39:0] m_axi_araddr;
  logic [   7:0] m_axi_arlen;
  logic [   2:0] m_axi_arsize;
  logic [   1:0] m_axi_arburst;
  logic          m_axi_arvalid;
  logic          m_axi_arready;
  logic [   3:0] m_axi_rid;
  logic [ 255:0] m_axi_rdata;
  logic [   1:0] m_axi_rresp;
  logic          m_axi_rlast;
  logic          m_axi_rvalid;
  logic          m_axi_rready;
  logic          m_err_write;
  logic          m_err_read;
  logic          m_err_unexpected;
  logic          m_stat_write_retry;

  bru_mem_if #(
      .WBUF_WORDS (WBUF_WORDS),
      .WBUF_FRAMES(WBUF_FRAMES),
      .AXI_ID_W   (4)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .cfg_dram_base      (cfg_dram_base),
      .cfg_slot_size_log2 (cfg_slot_size_log2),
      .cfg_mem_write_weight(cfg_mem_write_weight),
      .cfg_mem_read_weight(cfg_mem_read_weight),
      .s_frame_data_valid (s_frame_data_valid),
      .s_frame_data_ready (s_frame_data_ready),
      .s_frame_data       (s_frame_data),
      .s_frame_data_last  (s_frame_data_last),
      .s_frame_desc_valid (s_frame_desc_valid),
      .s_frame_desc_ready (s_frame_desc_ready),
      .s_frame_desc       (s_frame_desc),
      .m_wbuf_room        (m_wbuf_room),
      .m_write_done_valid (m_write_done_valid),
      .m_write_done_slot  (m_write_done_slot),
      .m_write_done_nocopy(m_write_done_nocopy),
      .m_nocopy_valid     (m_nocopy_valid),
      .m_nocopy_ready     (m_nocopy_ready),
      .m_nocopy_dest      (m_nocopy_dest),
      .m_nocopy_pos       (m_nocopy_pos),
      .m_nocopy_slot      (m_nocopy_slot),
      .m_nocopy_write     (m_nocopy_write),
      .s_nocopy_taken_valid(s_nocopy_taken_valid),
      .s_nocopy_taken_slot(s_nocopy_taken_slot),
      .s_nocopy_taken_write(s_nocopy_taken_write),
      .m_read_drop_valid  (m_read_drop_valid),
      .m_read_drop_slot   (m_read_drop_slot),
      .s_read_valid       (s_read_valid),
      .s_read_ready       (s_read_ready),
      .s_read_port        (s_read_port),
      .s_read_slot        (s_read_slot),
      .s_read_dest        (s_read_dest),
      .s_read_seq         (s_read_seq),
      .s_read_length      (s_read_length),
      .s_read_epoch       (s_read_epoch),
      .s_read_pos         (s_read_pos),
      .s_read_retries     (s_read_retries),
      .m_retx_room        (m_retx_room),
      .m_retx_desc_valid  (m_retx_desc_valid),
      .m_retx_desc_ready  (m_retx_desc_ready),
      .m_retx_desc        (m_retx_desc),
      .m_retx_data_valid  (m_retx_data_valid),
      .m_retx_data_ready  (m_retx_data_ready),
      .m_retx_data        (m_retx_data),
      .m_retx_data_last   (m_retx_data_last),
      .m_dest_reading     (m_dest_reading),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_err_write        (m_err_write),
      .m_err_read         (m_err_read),
      .m_err_read_fail    (m_err_read_fail),
      .m_err_unexpected   (m_err_unexpected),
      .m_stat_write_retry (m_stat_write_retry)
  );

  always #5 clk = !clk;

  // The give-up of a read is seen a cycle after it, when the read fail event pulses. Only its
  // time and slot come from the design, and the read model decides whether it was due.
  bit read_giveup_seen = 1'b0;
  int read_giveup_slot;

  always @(posedge clk) begin
    read_giveup_seen <= !rst && dut.read_return.drop_now;
    read_giveup_slot <= int'(dut.read_return.drop_slot);
  end


  // FRAME MODEL
  // Per slot: the frame in flight, metadata word first, and the slave's view of its attempts.
  logic [255:0] frame_words[int][$];
  int frame_dest[int];
  int frame_pos[int];
  bit in_flight[int];
  int failed_attempts[int];
  bit attempt_error[int];
  bit attempt_ok[int];
  int fail_plan[int];  // attempts still to fail, -1 for every attempt
  bit fail_payload_only[int];  // planned failures spare the burst with the metadata word
  bit write_lost[int];  // the slot's latest write was given up
  int slot_pool[$];
  int all_slots[$];
  logic [255:0] shadow[logic [34:0]];
  typedef struct {
    int slot;
    int dest;
    int pos;
    bit write;
  } nocopy_t;
  nocopy_t nocopy_expected[$];  // write and read give-ups not yet reported

  // TRACKER MODEL
  // Takes no-copy reports into an intake of two, like the window tracker, and returns each
  // one after a random delay, oldest first and at most one per cycle. A given-up write or read
  // keeps its slot until its report is back.
  typedef struct {
    int          slot;
    bit          write;
    int unsigned due;
  } taken_t;
  taken_t tracker_intake[$];
  int returned_write[int];  // returned, the completion not yet seen
  int returned_read[int];  // returned, the read drop not yet seen
  int unsigned return_delay_low = 0;
  int unsigned return_delay_high = 6;
  bit write_giveup_seen = 1'b0;  // a frame was given up in the cycle before
  int write_giveup_slot;
  int unsigned returns = 0;

  // KNOBS (percent per cycle)
  int unsigned p_start = 0;
  int unsigned p_gap = 0;
  int unsigned p_awready = 100;
  int unsigned p_wready = 100;
  int unsigned p_err = 0;
  int unsigned p_bad_id = 0;
  int unsigned p_read_beat = 0;
  int unsigned p_nocopy_ready = 100;
  int unsigned latency_low = 2;
  int unsigned latency_high = 20;
  int payload_low = 0;
  int payload_high = 8;
  int spurious_request = 0;
  int unsigned reset_request = 0;
  bit start_after_reset = 1'b0;
  int directed_slot = -1;  // next frame uses this slot when it is free
  bit error_exokay = 1'b0;  // planned failures answer EXOKAY, which is not OKAY
  bit force_both_unexpected = 1'b0;  // one B with a bad ID and one R beat in the same cycle
  int hold_before = -1;  // frame word the source does not offer yet, 0 for the metadata word
  int start_limit = SLOTS_USED;  // frames in flight at most before a new one starts

  // STATISTICS
  int unsigned cycle = 0;
  int unsigned frames_sent = 0;
  int unsigned frames_done = 0;
  int unsigned frames_given_up = 0;
  int unsigned frames_lost_to_reset = 0;
  int unsigned retries_expected = 0;
  int unsigned retries_seen = 0;
  int unsigned err_write_seen = 0;
  int unsigned unexpected_expected = 0;
  int unsigned unexpected_seen = 0;
  int unsigned mid_frame_stalls = 0;
  int unsigned bursts = 0;
  int unsigned split_frames = 0;
  int unsigned w_before_aw = 0;
  int unsigned w_beats = 0;
  int unsigned first_cycle_frames = 0;
  string failure = "";
  string phase_name = "";

  function automatic void fail(string message);
    if (failure == "") begin
      failure = {phase_name, ": ", message};
      $display("%0t cycle %0d: %s: %s", $time, cycle, phase_name, message);
    end
  endfunction

  function automatic logic [39:0] slot_base(int slot);
    return cfg_dram_base + (40'(slot) << cfg_slot_size_log2);
  endfunction

  function automatic int max_payload();
    int by_slot = (1 << cfg_slot_size_log2) / 32 - 1;
    return (by_slot < MAX_PAYLOAD_WORDS) ? by_slot : MAX_PAYLOAD_WORDS;
  endfunction

  `include "mem_if_read.svh"

  // AXI SLAVE MODEL
  typedef struct {
    logic [39:0] address;
    int          beats;
  } aw_t;
  typedef struct {
    logic [255:0] data;
    bit           last;
  } w_t;
  typedef struct {
    logic [1:0]  resp;
    int unsigned due;
    int          slot;
    bit          final_ok;  // the last burst of an attempt that succeeded
    bit          give_up;  // the last burst of the last attempt, which failed
  } b_t;
  aw_t         aw_queue                                              [$];
  w_t          w_queue                                               [$];
  b_t          b_queue                                               [$];
  int unsigned last_due = 0;
  bit          b_injected;  // the B on the bus now was not asked for
  b_t          b_current;
  bit          r_spurious;  // the R beat on the bus now has an ID with no burst

  task automatic complete_burst();
    aw_t aw = aw_queue.pop_front();
    int  slot = int'((aw.address - cfg_dram_base) >> cfg_slot_size_log2);
    int  offset = int'((aw.address - slot_base(slot)) >> 5);
    bit  final_burst;
    bit  error;
    b_t  b;
    if (!frame_words.exists(slot) || !in_flight[slot]) begin
      fail($sformatf("burst at %h for slot %0d with no frame in flight", aw.address, slot));
      repeat (aw.beats) void'(w_queue.pop_front());
      return;
    end
    final_burst = offset + aw.beats == frame_words[slot].size();
    if (offset + aw.beats > frame_words[slot].size()) begin
      fail($sformatf(
           "burst of %0d beats at word %0d runs past the %0d-word frame of slot %0d",
           aw.beats,
           offset,
           frame_words[slot].size(),
           slot
           ));
    end
    error = (fail_plan.exists(slot) && fail_plan[slot] != 0 &&
             !(offset == 0 && fail_payload_only.exists(slot))) || $urandom_range(99) < p_err;
    for (int beat = 0; beat < aw.beats; beat++) begin
      w_t w = w_queue.pop_front();
      if (w.last != (beat == aw.beats - 1)) begin
        fail($sformatf("WLAST %0b on beat %0d of %0d", w.last, beat, aw.beats));
      end
      // an errored write leaves junk in memory, which the retry must replace
      shadow[35'((aw.address>>5)+beat)] = error ? {8{$urandom}} : w.data;
    end
    bursts++;
    if (offset == 0 && !final_burst) split_frames++;
    attempt_error[slot] = attempt_error[slot] || error;
    b.give_up = 1'b0;
    if (final_burst) begin
      if (attempt_error[slot]) begin
        failed_attempts[slot]++;
        b.give_up = failed_attempts[slot] == ATTEMPTS;
        attempt_ok[slot] = 1'b0;
        if (fail_plan.exists(slot) && fail_plan[slot] > 0) fail_plan[slot]--;
      end else begin
        attempt_ok[slot] = 1'b1;
      end
      attempt_error[slot] = 1'b0;
    end
    if (error && error_exokay && fail_plan.exists(slot)) b.resp = EXOKAY;
    else b.resp = error ? ($urandom_range(1) ? SLVERR : DECERR) : OKAY;
    b.slot = slot;
    b.final_ok = final_burst && attempt_ok[slot];
    b.due = cycle + $urandom_range(latency_high, latency_low);
    if (b.due < last_due) b.due = last_due;
    last_due = b.due;
    b_queue.push_back(b);
  endtask

  task automatic slave_cycle();
    // handshakes of the cycle that ends now
    if (m_axi_awvalid && m_axi_awready) begin
      aw_t aw;
      int  slot;
      aw.address = m_axi_awaddr;
      aw.beats = int'(m_axi_awlen) + 1;
      slot = int'((m_axi_awaddr - cfg_dram_base) >> cfg_slot_size_log2);
      if (!in_flight.exists(slot) || !in_flight[slot]) begin
        fail($sformatf("write to slot %0d after its frame ended", slot));
      end else if (failed_attempts[slot] > 0) begin
        // every burst of an attempt after a failed one is a burst issued again
        retries_expected++;
      end
      if (w_queue.size() > 0) w_before_aw++;
      aw_queue.push_back(aw);
    end
    if (m_axi_wvalid && m_axi_wready) begin
      w_t w;
      w.data = m_axi_wdata;
      w.last = m_axi_wlast;
      w_queue.push_back(w);
      w_beats++;
    end
    // a B response and an R beat the block did not ask for are counted apart
    if (m_axi_bvalid && m_axi_bready && b_injected) unexpected_expected++;
    if (m_axi_bvalid && m_axi_bready && !b_injected && b_current.final_ok) begin
      // the slot now holds its frame and may be read
      write_open[b_current.slot] = 1'b0;
      stored_ok[b_current.slot]  = 1'b1;
    end
    if (m_axi_bvalid && m_axi_bready && !b_injected && b_current.give_up) begin
      write_giveup_seen = 1'b1;
      write_giveup_slot = b_current.slot;
    end
    while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) complete_burst();

    // next cycle
    if (!m_axi_bvalid || m_axi_bready) begin
      m_axi_bvalid <= 1'b0;
      b_injected   <= 1'b0;
      if (force_both_unexpected) begin
        // one cycle with both responses the block did not ask for
        force_both_unexpected <= 1'b0;
        force_r_spurious = 1'b1;
        m_axi_bvalid <= 1'b1;
        m_axi_bid    <= 4'd9;
        m_axi_bresp  <= OKAY;
        b_injected   <= 1'b1;
      end else if (b_queue.size() > 0 && b_queue[0].due <= cycle) begin
        b_t b = b_queue.pop_front();
        b_current = b;
        m_axi_bvalid <= 1'b1;
        m_axi_bid    <= 4'd0;
        m_axi_bresp  <= b.resp;
      end else if (spurious_request > 0 && aw_queue.size() == 0 && b_queue.size() == 0) begin
        // a response while nothing is outstanding
        spurious_request <= spurious_request - 1;
        m_axi_bvalid <= 1'b1;
        m_axi_bid    <= 4'd0;
        m_axi_bresp  <= OKAY;
        b_injected   <= 1'b1;
      end else if ($urandom_range(99) < p_bad_id) begin
        // a response with an ID that is never issued
        m_axi_bvalid <= 1'b1;
        m_axi_bid    <= 4'($urandom_range(15, 1));
        m_axi_bresp  <= OKAY;
        b_injected   <= 1'b1;
      end
    end
    m_axi_awready <= $urandom_range(99) < p_awready;
    m_axi_wready <= $urandom_range(99) < p_wready;
  endtask

  // FRAME SOURCE
  int source_state = 0;  // 0 idle, 1 payload, 2 descriptor
  int source_slot;
  int source_index;

  task automatic start_frame();
    int slot;
    int payload;
    int index;
    logic [255:0] meta;
    if (slot_pool.size() == 0) return;
    if (SLOTS_USED - slot_pool.size() >= start_limit) return;
    index = $urandom_range(slot_pool.size() - 1);
    if (directed_slot >= 0) begin
      index = -1;
      foreach (slot_pool[position]) if (slot_pool[position] == directed_slot) index = position;
      if (index < 0) return;
    end
    // a slot with a read outstanding still holds a reference and is not cut again
    if (read_of_slot.exists(slot_pool[index])) return;
    directed_slot = -1;
    slot = slot_pool[index];
    slot_pool.delete(index);
    payload = $urandom_range(payload_high, payload_low);
    if (payload > max_payload()) payload = max_payload();
    meta = {8{$urandom}};
    meta[255:200] = '0;
    meta[199:192] = '0;  // retry count is zero in DRAM
    meta[173:160] = 14'(slot);
    meta[189:176] = 14'($urandom);
    meta[44:40] = 5'($urandom);
    meta[79:64] = (payload == 0) ? 16'd0 : 16'(payload * 32 - $urandom_range(31));
    frame_words[slot] = {};
    frame_words[slot].push_back(meta);
    for (int word = 0; word < payload; word++) frame_words[slot].push_back({8{$urandom}});
    frame_dest[slot] = int'(meta[44:40]);
    frame_pos[slot] = int'(meta[189:176]);
    in_flight[slot] = 1'b1;
    stored_ok[slot] = 1'b0;
    write_lost.delete(slot);
    failed_attempts[slot] = 0;
    attempt_error[slot] = 1'b0;
    attempt_ok[slot] = 1'b0;
    source_slot = slot;
    source_index = 1;
    frames_sent++;
    if (payload == 0) begin
      source_state = 2;
      write_entering[slot] = 1'b1;
      s_frame_desc_valid <= 1'b1;
      s_frame_desc       <= meta;
    end else begin
      source_state = 1;
      s_frame_data_valid <= 1'b1;
      s_frame_data       <= frame_words[slot][1];
      s_frame_data_last  <= payload == 1;
    end
  endtask

  task automatic source_cycle();
    if (source_state == 1 && s_frame_data_valid && !s_frame_data_ready) mid_frame_stalls++;
    if (s_frame_data_valid && s_frame_data_ready) begin
      write_entering[source_slot] = 1'b1;
      source_index++;
      s_frame_data_valid <= 1'b0;
      if (source_index == frame_words[source_slot].size()) begin
        source_state = 2;
      end
    end
    if (s_frame_desc_valid && s_frame_desc_ready) begin
      s_frame_desc_valid <= 1'b0;
      write_open[source_slot] = 1'b1;
      write_entering[source_slot] = 1'b0;
      source_state = 0;
    end
    case (source_state)
      0: begin
        // the buffer is empty in the first cycle after reset, where room is not yet sampled
        if (start_after_reset || (m_wbuf_room && $urandom_range(99) < p_start)) begin
          if (start_after_reset) first_cycle_frames++;
          start_after_reset = 1'b0;
          start_frame();
        end
      end
      1: begin
        if (!s_frame_data_valid || s_frame_data_ready) begin
          if (source_index < frame_words[source_slot].size() && source_index != hold_before &&
              $urandom_range(99) >= p_gap) begin
            s_frame_data_valid <= 1'b1;
            s_frame_data       <= frame_words[source_slot][source_index];
            s_frame_data_last  <= source_index == frame_words[source_slot].size() - 1;
          end
        end
      end
      default: begin
        if (!s_frame_desc_valid || s_frame_desc_ready) begin
          if (hold_before != 0 && $urandom_range(99) >= p_gap) begin
            s_frame_desc_valid <= 1'b1;
            s_frame_desc       <= frame_words[source_slot][0];
          end
        end
      end
    endcase
  endtask

  // RESULTS
  function automatic void expect_nocopy(int slot, int dest, int pos, bit write);
    nocopy_t entry;
    entry.slot  = slot;
    entry.dest  = dest;
    entry.pos   = pos;
    entry.write = write;
    nocopy_expected.push_back(entry);
  endfunction

  task automatic result_cycle();
    // the give-up of a frame, a cycle after its last response, with the write error event
    if (write_giveup_seen) begin
      int slot = write_giveup_slot;
      write_giveup_seen = 1'b0;
      if (failed_attempts[slot] != ATTEMPTS) begin
        fail($sformatf(
             "slot %0d given up after %0d failed attempts, expected %0d",
             slot,
             failed_attempts[slot],
             ATTEMPTS
             ));
      end
      if (!m_err_write) fail("give-up without the write error event");
      write_open[slot] = 1'b0;
      write_lost[slot] = 1'b1;
      expect_nocopy(slot, frame_dest[slot], frame_pos[slot], 1'b1);
      frames_given_up++;
    end else if (m_err_write) begin
      fail("write error event without a give-up");
    end
    if (m_write_done_valid) begin
      int slot = int'(m_write_done_slot);
      if (!in_flight.exists(slot) || !in_flight[slot]) begin
        fail($sformatf("write done for slot %0d with no frame in flight", slot));
      end else if (!m_write_done_nocopy) begin
        if (!attempt_ok[slot]) begin
          fail($sformatf("write done for slot %0d before an attempt succeeded", slot));
        end
        if (failed_attempts[slot] >= ATTEMPTS) begin
          fail($sformatf("slot %0d written after %0d failed attempts", slot, failed_attempts[slot]
               ));
        end
        foreach (frame_words[slot][word]) begin
          logic [34:0] address = 35'((slot_base(slot) >> 5) + word);
          if (!shadow.exists(address) || shadow[address] !== frame_words[slot][word]) begin
            fail($sformatf("slot %0d word %0d wrong in memory after its final OKAY", slot, word));
            break;
          end
        end
        frames_done++;
      end else if (!returned_write.exists(slot)) begin
        fail($sformatf("write reference of slot %0d dropped before its report was returned",
                       slot));
      end else if (--returned_write[slot] == 0) begin
        returned_write.delete(slot);
      end
      if (in_flight.exists(slot) && in_flight[slot]) begin
        in_flight[slot] = 1'b0;
        slot_pool.push_back(slot);
      end
    end
    if (m_err_write) err_write_seen++;
    if (m_stat_write_retry) retries_seen++;
    if (m_err_unexpected) unexpected_seen++;
    if (m_nocopy_valid && m_nocopy_ready) begin
      int found = -1;
      foreach (nocopy_expected[index]) begin
        if (found < 0 && nocopy_expected[index].slot == int'(m_nocopy_slot) &&
            nocopy_expected[index].write == m_nocopy_write)
          found = index;
      end
      if (found < 0) begin
        fail($sformatf("no-copy report for slot %0d kind %0d without a give-up", m_nocopy_slot,
                       m_nocopy_write));
      end else begin
        nocopy_t entry = nocopy_expected[found];
        nocopy_expected.delete(found);
        if (int'(m_nocopy_dest) != entry.dest || int'(m_nocopy_pos) != entry.pos) begin
          fail($sformatf(
               "no-copy report slot %0d dest %0d pos %0d, expected dest %0d pos %0d",
               m_nocopy_slot,
               m_nocopy_dest,
               m_nocopy_pos,
               entry.dest,
               entry.pos
               ));
        end
        tracker_intake.push_back('{int'(m_nocopy_slot), m_nocopy_write,
                                 cycle + $urandom_range(return_delay_high, return_delay_low)});
      end
    end
    // one return a cycle, the oldest report first
    s_nocopy_taken_valid <= 1'b0;
    if (tracker_intake.size() > 0 && tracker_intake[0].due <= cycle) begin
      taken_t taken = tracker_intake.pop_front();
      s_nocopy_taken_valid <= 1'b1;
      s_nocopy_taken_slot  <= 14'(taken.slot);
      s_nocopy_taken_write <= taken.write;
      if (taken.write)
        returned_write[taken.slot] = returned_write.exists(taken.slot) ?
            returned_write[taken.slot] + 1 : 1;
      else
        returned_read[taken.slot] = returned_read.exists(taken.slot) ?
            returned_read[taken.slot] + 1 : 1;
      returns++;
    end
    m_nocopy_ready <= $urandom_range(99) < p_nocopy_ready && tracker_intake.size() < 2;
  endtask

  // RESET
  task automatic model_reset();
    foreach (in_flight[slot]) begin
      if (in_flight[slot]) begin
        frames_lost_to_reset++;
        in_flight[slot] = 1'b0;
      end
    end
    read_model_reset();
    slot_pool = all_slots;
    // events of frames cut off by the reset may be lost with them
    retries_expected = retries_seen;
    unexpected_expected = unexpected_seen;
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    nocopy_expected.delete();
    tracker_intake.delete();
    returned_write.delete();
    returned_read.delete();
    write_giveup_seen = 1'b0;
    last_due = 0;
    source_state = 0;
    directed_slot = -1;
    hold_before = -1;
  endtask

  int unsigned seed;
  bit          stimulus_seeded = 1'b0;
  int unsigned retry_lag = 0;

  // Outputs are sampled before the edge and inputs change after it. This process seeds its
  // own random generator.
  always @(posedge clk) begin
    if (!stimulus_seeded) begin
      process::self().srandom(seed);
      stimulus_seeded <= 1'b1;
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST mem_if FAIL watchdog after %0d cycles in %s", cycle, phase_name);
      $finish;
    end
    if (reset_request > 0) begin
      reset_request <= reset_request - 1;
      rst <= reset_request > 1;
      model_reset();
      s_frame_data_valid <= 1'b0;
      s_frame_desc_valid <= 1'b0;
      m_axi_awready      <= 1'b0;
      m_axi_wready       <= 1'b0;
      m_axi_bvalid       <= 1'b0;
      m_axi_rvalid       <= 1'b0;
      m_axi_arready      <= 1'b0;
      b_injected         <= 1'b0;
      r_spurious         <= 1'b0;
      m_nocopy_ready     <= 1'b0;
      s_nocopy_taken_valid <= 1'b0;
      s_read_valid       <= 1'b0;
      m_retx_desc_ready  <= '0;
      m_retx_data_ready  <= '0;
      if (reset_request == 1) begin
        start_after_reset = 1'b1;
        source_cycle();
        read_source_cycle(1'b1);
      end
    end else if (!rst) begin
      // read give-ups are expected before the no-copy port is checked
      read_result_cycle();
      result_cycle();
      slave_cycle();
      slave_read_cycle();
      source_cycle();
      read_source_cycle(1'b0);
    end
  end

  // PHASES
  task automatic configure(int slot_log2);
    cfg_slot_size_log2 = 4'(slot_log2);
    // a new layout leaves no frame readable
    foreach (stored_ok[slot]) stored_ok[slot] = 1'b0;
    cfg_dram_base = {12'($urandom_range(4095)), 28'd0} | {12'd0, 14'($urandom), 14'd0};
  endtask

  // the configuration changes only while the block is in reset
  task automatic do_reset(int cycles, int slot_log2 = 0);
    reset_request = cycles + 1;
    @(posedge clk);
    while (!rst) @(posedge clk);
    if (slot_log2 != 0) configure(slot_log2);
    while (reset_request != 0) @(posedge clk);
  endtask

  task automatic settle(int limit);
    int waited = 0;
    p_start = 0;
    while ((slot_pool.size() != SLOTS_USED || source_state != 0 || b_queue.size() != 0 ||
            nocopy_expected.size() != 0 || tracker_intake.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    read_settle(limit);
    repeat (20) @(posedge clk);
    if (slot_pool.size() != SLOTS_USED) begin
      fail($sformatf("%0d frames never ended", SLOTS_USED - slot_pool.size()));
    end
    if (nocopy_expected.size() != 0) begin
      fail($sformatf("%0d no-copy reports never sent", nocopy_expected.size()));
    end
    if (returned_write.size() != 0 || returned_read.size() != 0) begin
      fail($sformatf("%0d returned writes and %0d returned reads never dropped",
                     returned_write.size(), returned_read.size()));
    end
  endtask

  task automatic check_counts();
    if (retries_seen != retries_expected) begin
      fail($sformatf(
           "%0d retry events, %0d failed attempts were retried", retries_seen, retries_expected));
    end
    if (err_write_seen != frames_given_up) begin
      fail($sformatf("%0d write error events for %0d give-ups", err_write_seen, frames_given_up));
    end
    if (unexpected_seen != unexpected_expected) begin
      fail($sformatf(
           "%0d unexpected-response events for %0d unexpected responses",
           unexpected_seen,
           unexpected_expected
           ));
    end
    if (mid_frame_stalls != 0) fail($sformatf("%0d stalls inside a frame", mid_frame_stalls));
    read_check_counts();
  endtask

  task automatic random_traffic(int cycles);
    p_start = 60;
    repeat (cycles) @(posedge clk);
  endtask

  // Bursts of one write of the frame in a 16 KB slot, which starts on a 4 KB boundary.
  function automatic int frame_bursts(int slot);
    return (frame_words[slot].size() + 127) / 128;
  endfunction

  task automatic case_write_error_retry();
    int retries_before;
    int given_up_before;
    int retried_bursts;
    int slot_retried = all_slots[1];
    int slot_failing = all_slots[2];
    phase_name = "write_error_retry";
    p_err = 0;
    p_bad_id = 0;
    p_read_beat = 0;
    payload_low = 150;
    payload_high = 280;
    retries_before = retries_seen;
    given_up_before = frames_given_up;
    // first two attempts fail, the third lands
    // the plan is set once the frame has started, so a frame still in flight on the slot
    // keeps its own outcome
    directed_slot = slot_retried;
    p_start = 100;
    while (directed_slot >= 0) @(posedge clk);
    fail_plan[slot_retried] = 2;
    p_start = 0;
    retried_bursts = 2 * frame_bursts(slot_retried);
    settle(20000);
    if (retries_seen - retries_before != retried_bursts) begin
      fail($sformatf(
           "slot %0d: %0d bursts written again, expected %0d",
           slot_retried,
           retries_seen - retries_before,
           retried_bursts
           ));
    end
    // every attempt fails: three retries, then no copy
    // the plan is set once the frame has started, so a frame still in flight on the slot
    // keeps its own outcome
    directed_slot = slot_failing;
    p_start = 100;
    while (directed_slot >= 0) @(posedge clk);
    fail_plan[slot_failing] = -1;
    p_start = 0;
    retried_bursts += 3 * frame_bursts(slot_failing);
    settle(20000);
    if (frames_given_up - given_up_before != 1) fail("the failing frame was not given up");
    if (retries_seen - retries_before != retried_bursts) begin
      fail($sformatf(
           "%0d bursts written again in the case, expected %0d",
           retries_seen - retries_before,
           retried_bursts
           ));
    end
    fail_plan.delete(slot_failing);
    fail_plan.delete(slot_retried);
    check_counts();
    $display("CASE write_error_retry %s", (failure == "") ? "PASS" : "FAIL");
  endtask

  // EXOKAY is not OKAY, so the frame is written again.
  task automatic case_exokay_is_error();
    int retries_before = retries_seen;
    int slot = all_slots[3];
    int expected;
    phase_name = "exokay_is_error";
    p_err = 0;
    p_bad_id = 0;
    p_read_beat = 0;
    payload_low = 10;
    payload_high = 200;
    error_exokay = 1'b1;
    // the plan is set once the frame has started, so a frame still in flight on the slot
    // keeps its own outcome
    directed_slot = slot;
    p_start = 100;
    while (directed_slot >= 0) @(posedge clk);
    fail_plan[slot] = 1;
    p_start = 0;
    expected = frame_bursts(slot);
    settle(20000);
    if (retries_seen - retries_before != expected) begin
      fail($sformatf(
           "EXOKAY response: %0d bursts written again, expected %0d",
           retries_seen - retries_before,
           expected
           ));
    end
    error_exokay = 1'b0;
    fail_plan.delete(slot);
    check_counts();
    $display("CASE exokay_is_error %s", (failure == "") ? "PASS" : "FAIL");
  endtask

  // Six frames fail every attempt while the no-copy reports are held off. Each is given up
  // after exactly three retries, and the reports all arrive once they are taken.
  task automatic case_nocopy_backpressure();
    int given_up_before = frames_given_up;
    int retries_before = retries_seen;
    int expected = 0;
    phase_name = "nocopy_backpressure";
    p_err = 0;
    p_bad_id = 0;
    p_read_beat = 0;
    payload_low = 0;
    payload_high = 40;
    p_nocopy_ready = 0;
    for (int index = 4; index < 10; index++) begin
      int slot = all_slots[index];
      // the plan is set once the frame has started, so a frame still in flight on the slot
      // keeps its own outcome
      directed_slot = slot;
      p_start = 100;
      while (directed_slot >= 0) @(posedge clk);
      fail_plan[slot] = -1;
      p_start = 0;
      expected += 3 * frame_bursts(slot);
    end
    repeat (4000) @(posedge clk);
    p_nocopy_ready = 100;
    settle(40000);
    if (frames_given_up - given_up_before != 6) begin
      fail($sformatf("%0d of 6 failing frames given up", frames_given_up - given_up_before));
    end
    if (retries_seen - retries_before != expected) begin
      fail($sformatf(
           "%0d bursts written again, expected %0d", retries_seen - retries_before, expected));
    end
    for (int index = 4; index < 10; index++) fail_plan.delete(all_slots[index]);
    check_counts();
    $display("CASE nocopy_backpressure %s", (failure == "") ? "PASS" : "FAIL");
  endtask

  // A B response with a bad ID and an R beat in one cycle count as two unexpected responses.
  task automatic case_unexpected_same_cycle();
    int seen_before;
    phase_name = "unexpected_same_cycle";
    p_start = 0;
    p_bad_id = 0;
    p_read_beat = 0;
    settle(20000);
    seen_before = unexpected_seen;
    force_both_unexpected = 1'b1;
    while (force_both_unexpected) @(posedge clk);
    repeat (10) @(posedge clk);
    if (unexpected_seen - seen_before != 2) begin
      fail($sformatf(
           "%0d unexpected-response events for a bad B and an R beat in one cycle",
           unexpected_seen - seen_before
           ));
    end
    check_counts();
    $display("CASE unexpected_same_cycle %s", (failure == "") ? "PASS" : "FAIL");
  endtask

  `include "mem_if_read_cases.svh"

  // RETURNS HELD BACK
  // Given-up writes and a given-up read keep their slots until the tracker returns their
  // reports. With each return held back for 3,000 cycles, no completion or read drop comes for
  // them, their slots are not written again, and the error events still come at the give-up.
  task automatic case_nocopy_return_late();
    int writes[$];
    int read_slot;
    int given_up_before;
    int reads_before;
    int returns_before;
    int waited;
    phase_name = "nocopy_return_late";
    p_err = 0;
    p_bad_id = 0;
    p_read_beat = 0;
    p_read_err = 0;
    p_nocopy_ready = 100;
    fill_slots(4000, 0, 40);
    for (int index = 10; index < 13; index++) writes.push_back(all_slots[index]);
    do read_slot = pick_readable(); while (read_slot >= 0 && read_slot inside {writes});
    if (read_slot < 0) begin
      fail("no frame left to read");
      return;
    end
    given_up_before = frames_given_up;
    reads_before = reads_dropped;
    returns_before = returns;
    return_delay_low = 3000;
    return_delay_high = 3000;
    read_fail_plan[read_slot] = ATTEMPTS;
    directed_read(read_slot, 1);
    foreach (writes[index]) begin
      // the plan is set once the frame has started, so a frame still in flight on the slot
      // keeps its own outcome
      directed_slot = writes[index];
      p_start = 100;
      while (directed_slot >= 0) @(posedge clk);
      fail_plan[writes[index]] = -1;
      p_start = 0;
    end
    waited = 0;
    while ((frames_given_up - given_up_before != 3 || reads_dropped - reads_before != 1) &&
           waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (frames_given_up - given_up_before != 3 || reads_dropped - reads_before != 1)
      fail($sformatf("%0d of 3 writes and %0d of 1 read given up",
                     frames_given_up - given_up_before, reads_dropped - reads_before));
    repeat (2000) begin
      @(posedge clk);
      foreach (writes[index]) begin
        if (!in_flight[writes[index]])
          fail($sformatf("slot %0d free before its report came back", writes[index]));
      end
      if (!read_of_slot.exists(read_slot))
        fail($sformatf("read of slot %0d dropped before its report came back", read_slot));
    end
    if (returns != returns_before) fail("a report came back before its delay");
    return_delay_low  = 0;
    return_delay_high = 6;
    settle(40000);
    read_settle(40000);
    if (returns - returns_before != 4)
      fail($sformatf("%0d of 4 reports came back", returns - returns_before));
    foreach (writes[index]) fail_plan.delete(writes[index]);
    read_fail_plan.delete();
    check_counts();
    $display("CASE nocopy_return_late %s", (failure == "") ? "PASS" : "FAIL");
  endtask

  // COMPLETIONS BESIDE RETURNED WRITES
  // Six frames are given up while their reports are held, four in the no-copy queue and two
  // in the tracker's intake, so BREADY falls and the responses of many short frames queue up
  // behind them. Once the reports are let go, those responses come back to back, so an OKAY
  // completion leaves in every cycle while the returned writes wait beside them. Every
  // completion and every returned write comes out once.
  int unsigned return_queue_peak = 0;

  always @(posedge clk) begin
    if (!rst && int'(dut.write_response.return_queue.count) > return_queue_peak)
      return_queue_peak = int'(dut.write_response.return_queue.count);
  end

  task automatic case_write_done_merge();
    int done_before;
    int given_up_before;
    int returns_before;
    int waited;
    phase_name = "write_done_merge";
    p_err = 0;
    p_bad_id = 0;
    p_read_beat = 0;
    p_gap = 0;
    p_awready = 100;
    p_wready = 100;
    p_nocopy_ready = 100;
    latency_low = 2;
    latency_high = 4;
    settle(20000);
    done_before = frames_done;
    given_up_before = frames_given_up;
    returns_before = returns;
    return_queue_peak = 0;
    payload_low = 0;
    payload_high = 2;
    return_delay_low = 100000;
    return_delay_high = 100000;
    for (int index = 20; index < 26; index++) begin
      directed_slot = all_slots[index];
      p_start = 100;
      while (directed_slot >= 0) @(posedge clk);
      fail_plan[all_slots[index]] = -1;
      p_start = 0;
    end
    waited = 0;
    while (frames_given_up - given_up_before != 6 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (frames_given_up - given_up_before != 6)
      fail($sformatf("%0d of 6 frames given up", frames_given_up - given_up_before));
    // short frames fill the write buffer while BREADY is low
    p_start = 100;
    repeat (1500) @(posedge clk);
    p_start = 0;
    repeat (200) @(posedge clk);
    if (m_axi_bready) fail("BREADY high with the no-copy reports held");
    foreach (tracker_intake[index]) tracker_intake[index].due = cycle;
    return_delay_low  = 0;
    return_delay_high = 0;
    settle(40000);
    if (returns - returns_before != 6)
      fail($sformatf("%0d of 6 reports came back", returns - returns_before));
    if (return_queue_peak < 2)
      fail($sformatf("returned writes waited %0d deep beside completions", return_queue_peak));
    $display("write done merge: %0d completions, %0d returned writes, %0d deep at most",
             frames_done - done_before, returns - returns_before, return_queue_peak);
    for (int index = 20; index < 26; index++) fail_plan.delete(all_slots[index]);
    return_delay_high = 6;
    check_counts();
    $display("CASE write_done_merge %s", (failure == "") ? "PASS" : "FAIL");
  endtask

  initial begin
    int unsigned stream_start;
    int unsigned beats_start;
    int unsigned stream_cycles;
    int unsigned stream_beats;
    string only_case;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", only_case)) only_case = "";
    process::self().srandom(seed);
    // slots 0 and 16383 and random others
    all_slots.push_back(0);
    all_slots.push_back(16383);
    while (all_slots.size() < SLOTS_USED) begin
      int slot;
      bit seen;
      slot = $urandom_range(16382, 1);
      seen = 1'b0;
      foreach (all_slots[index]) if (all_slots[index] == slot) seen = 1'b1;
      if (!seen) all_slots.push_back(slot);
    end
    slot_pool = all_slots;
    s_frame_data_valid = 1'b0;
    s_frame_desc_valid = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_rvalid = 1'b0;
    m_nocopy_ready = 1'b0;
    s_nocopy_taken_valid = 1'b0;
    s_nocopy_taken_slot = '0;
    s_nocopy_taken_write = 1'b0;
    b_injected = 1'b0;
    r_spurious = 1'b0;
    m_axi_arready = 1'b0;
    s_read_valid = 1'b0;
    m_retx_desc_ready = '0;
    m_retx_data_ready = '0;
    cfg_mem_write_weight = 16'd4096;
    cfg_mem_read_weight = 16'd4096;
    configure(13);

    // RESET WITH A FRAME IN THE FIRST CYCLE AFTER IT
    phase_name = "first frame";
    do_reset(3);
    settle(5000);

    if (only_case == "write_error_retry") begin
      do_reset(2, 14);
      case_write_error_retry();
    end else if (only_case == "exokay_is_error") begin
      do_reset(2, 14);
      case_exokay_is_error();
    end else if (only_case == "nocopy_backpressure") begin
      do_reset(2, 14);
      case_nocopy_backpressure();
    end else if (only_case == "unexpected_same_cycle") begin
      do_reset(2, 14);
      case_unexpected_same_cycle();
    end else if (only_case == "reads") begin
      do_reset(2, 14);
      case_random_reads();
    end else if (only_case == "read_errors") begin
      do_reset(2, 14);
      case_read_errors();
    end else if (only_case == "read_after_write") begin
      do_reset(2, 14);
      case_read_after_write();
    end else if (only_case == "read_while_entering") begin
      do_reset(2, 14);
      case_read_while_entering();
    end else if (only_case == "read_during_write_stall") begin
      do_reset(2, 14);
      case_read_during_write_stall();
    end else if (only_case == "write_behind_reads") begin
      do_reset(2, 14);
      case_write_behind_reads();
    end else if (only_case == "read_after_give_up") begin
      do_reset(2, 14);
      case_read_after_give_up();
    end else if (only_case == "full_load") begin
      do_reset(2, 14);
      case_full_load();
    end else if (only_case == "nocopy_return_late") begin
      do_reset(2, 14);
      case_nocopy_return_late();
    end else if (only_case == "write_done_merge") begin
      do_reset(2, 14);
      case_write_done_merge();
    end else if (only_case == "retx_rate") begin
      do_reset(2, 14);
      case_retx_rate();
    end else begin
      // PLAIN WRITES WITH BURST SPLITS
      phase_name   = "plain writes";
      payload_low  = 0;
      payload_high = 255;
      random_traffic(40000);
      settle(20000);
      check_counts();

      // BACKPRESSURE AND RANDOM ERRORS
      phase_name = "backpressure and errors";
      do_reset(2, 14);
      payload_low = 0;
      payload_high = 280;
      p_gap = 20;
      p_awready = 40;
      p_wready = 60;
      p_err = 8;
      p_nocopy_ready = 30;
      latency_low = 1;
      latency_high = 200;
      random_traffic(80000);
      settle(100000);
      check_counts();

      // SMALL FRAMES IN SMALL SLOTS
      phase_name = "small slots";
      do_reset(2, 11);
      payload_low = 0;
      payload_high = 63;
      p_err = 5;
      random_traffic(40000);
      settle(100000);
      check_counts();

      // NAMED CASE
      p_gap = 0;
      p_awready = 100;
      p_wready = 100;
      p_nocopy_ready = 100;
      latency_low = 2;
      latency_high = 20;
      do_reset(2, 14);
      case_write_error_retry();
      case_exokay_is_error();
      case_nocopy_backpressure();
      case_unexpected_same_cycle();

      // UNEXPECTED RESPONSES
      phase_name = "unexpected responses";
      spurious_request = 3;
      while (spurious_request != 0) @(posedge clk);
      repeat (10) @(posedge clk);
      if (unexpected_seen != unexpected_expected || unexpected_expected < 3) begin
        fail($sformatf("%0d of %0d spurious responses flagged", unexpected_seen, unexpected_expected
             ));
      end
      if (frames_done + frames_given_up + frames_lost_to_reset != frames_sent) begin
        fail("a spurious response ended a frame");
      end
      p_bad_id = 3;
      p_read_beat = 3;
      p_err = 5;
      payload_low = 0;
      payload_high = 280;
      random_traffic(40000);
      p_bad_id = 0;
      p_read_beat = 0;
      settle(100000);
      check_counts();

      // WRITE THROUGHPUT
      // The buffer fills while WREADY is low; once it is high every cycle carries a beat.
      phase_name = "throughput";
      p_err = 0;
      p_wready = 0;
      payload_low = 280;
      payload_high = 280;
      random_traffic(3000);
      p_start  = 100;
      p_wready = 100;
      @(posedge clk);
      while (!m_axi_wvalid) @(posedge clk);
      stream_start = cycle;
      beats_start  = w_beats;
      repeat (2000) @(posedge clk);
      stream_cycles = cycle - stream_start;
      stream_beats  = w_beats - beats_start;
      $display("throughput: %0d beats in %0d cycles", stream_beats, stream_cycles);
      if (stream_beats * 100 < stream_cycles * 97) begin
        fail($sformatf("%0d beats in %0d cycles with WREADY high", stream_beats, stream_cycles));
      end
      settle(100000);
      check_counts();

      // RETRANSMISSION READS
      p_nocopy_ready = 100;
      do_reset(2, 14);
      case_random_reads();
      case_read_errors();
      case_read_after_write();
      case_read_while_entering();
      case_read_during_write_stall();
      case_read_after_give_up();
      case_full_load();
      case_retx_rate();
      case_write_behind_reads();
      case_nocopy_return_late();
      case_write_done_merge();

      // RESET IN MID-TRAFFIC
      for (int round = 0; round < 4; round++) begin
        phase_name = $sformatf("reset round %0d", round);
        p_err = 6;
        p_gap = 10;
        p_awready = 70;
        p_wready = 70;
        payload_low = 0;
        payload_high = 280;
        latency_high = 100;
        p_read_start = 30;
        p_read_err = 5;
        p_arready = 70;
        p_retx_ready = 70;
        random_traffic($urandom_range(6000, 200));
        // odd rounds keep the slot layout, so a read can be issued in the first cycle after it
        do_reset($urandom_range(4, 1), (round % 2 == 1) ? 0 : $urandom_range(14, 11));
        random_traffic(6000);
        settle(100000);
        check_counts();
      end
    end

    if (first_cycle_frames == 0) fail("no frame started in the first cycle after reset");
    if (only_case == "" && split_frames == 0) fail("no frame was split at a 4 KB boundary");
    if (only_case == "" && w_before_aw == 0) fail("W never ran ahead of AW");
    if (only_case == "") check_read_coverage();
    $display("frames %0d done %0d given up %0d lost to reset %0d bursts %0d split %0d", frames_sent,
             frames_done, frames_given_up, frames_lost_to_reset, bursts, split_frames);
    $display("retries %0d unexpected %0d first-cycle frames %0d W ahead of AW %0d", retries_seen,
             unexpected_seen, first_cycle_frames, w_before_aw);
    $display("reads %0d delivered %0d given up %0d lost to reset %0d read errors %0d",
             reads_issued, reads_delivered, reads_dropped, reads_lost_to_reset, read_errors_seen);
    $display("read bursts %0d split frames %0d interleaved beats %0d out-of-order ends %0d",
             read_bursts, read_split_frames, interleaved_beats, out_of_order_ends);
    $display("failure kinds: response %0d early RLAST %0d late RLAST %0d metadata %0d",
             failure_kinds[0], failure_kinds[1], failure_kinds[2], failure_kinds[3]);
    $display("deliveries per port %0d %0d %0d %0d, reads behind a write %0d, first-cycle reads %0d",
             port_deliveries[0], port_deliveries[1], port_deliveries[2], port_deliveries[3],
             reads_waited_write, first_cycle_reads);
    if (failure == "") begin
      $display("TEST mem_if PASS");
    end else begin
      $display("TEST mem_if FAIL %s", failure);
    end
    $finish;
  end

endmodule
