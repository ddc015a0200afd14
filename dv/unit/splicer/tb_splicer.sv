// Unit test of bru_splicer against models of the ingress links, slot allocator, window tracker,
// port schedulers and frame sink.
module tb_splicer;

  import splicer_models::*;

  `include "bru_defs.vh"

  localparam int PORTS = 4;
  localparam int LINKS = 4;
  localparam int LINK_STREAMS = 16;
  localparam int STREAMS = LINKS * LINK_STREAMS;
  localparam int DESTS = 32;
  localparam int WORD_BYTES = BRU_DATA_BYTES;
  localparam int LINK_QUEUE = 2;  // fragments a link holds from its cut to its last word
  localparam int STREAM_EVENTS = 4;  // events a stream may queue
  localparam int SLOT_POOL = 96;
  localparam int WBUF_WORDS = 320;  // a maximum frame fits, two do not
  // The room signal is registered and sampled a cycle before the words move, so it is
  // raised with a few words to spare above a maximum frame and its descriptor.
  localparam int ROOM_WORDS = BRU_MAX_PAYLOAD_WORDS + 1 + 4;
  localparam int FRAME_CYCLES_1400 = 45;
  localparam int WATCHDOG_CYCLES = 1_500_000;
  localparam int DRAIN_CYCLES = 100_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = !clk;

  // DUT PORTS
  logic [PORTS-1:0] s_cut_valid;
  logic [PORTS-1:0] s_cut_ready;
  logic [PORTS*BRU_DEST_W-1:0] s_cut_dest;
  logic [PORTS-1:0] m_cut_done_valid;
  logic m_cut_done_ok;
  logic [BRU_DEST_W-1:0] m_cut_done_dest;
  logic [BRU_LEN_W-1:0] m_cut_done_length;
  logic [LINKS*DESTS-1:0] s_link_dest_ready;
  logic [STREAMS-1:0] s_link_stream_ready;
  logic [STREAMS*BRU_DEST_W-1:0] s_link_stream_dest;
  logic [LINKS-1:0] m_link_cut_valid;
  logic [LINKS-1:0] m_link_cut_ready;
  logic [3:0] m_link_cut_stream;
  logic [LINKS-1:0] s_link_frag_valid;
  logic [LINKS*BRU_LEN_W-1:0] s_link_frag_length;
  logic [LINKS-1:0] s_link_frag_first;
  logic [LINKS-1:0] s_link_frag_last;
  logic [LINKS-1:0] s_link_frag_trunc;
  logic [LINKS-1:0] s_link_frag_error;
  logic [LINKS*3-1:0] s_link_frag_shift;
  logic [LINKS-1:0] s_link_data_valid;
  logic [LINKS-1:0] s_link_data_ready;
  logic [LINKS*BRU_DATA_W-1:0] s_link_data;
  logic [LINKS-1:0] s_link_data_last;
  logic m_alloc_valid;
  logic m_alloc_ready;
  logic [BRU_DEST_W-1:0] m_alloc_dest;
  logic s_alloc_rsp_valid;
  logic s_alloc_rsp_ok;
  logic [BRU_SLOT_W-1:0] s_alloc_rsp_slot;
  logic m_alloc_cancel_valid;
  logic [BRU_SLOT_W-1:0] m_alloc_cancel_slot;
  logic m_reserve_valid;
  logic m_reserve_ready;
  logic [BRU_DEST_W-1:0] m_reserve_dest;
  logic s_reserve_rsp_valid;
  logic s_reserve_rsp_ok;
  logic [BRU_SEQ_W-1:0] s_reserve_rsp_seq;
  logic [BRU_EPOCH_W-1:0] s_reserve_rsp_epoch;
  logic [BRU_POS_W-1:0] s_reserve_rsp_pos;
  logic m_record_valid;
  logic m_record_ready;
  logic [BRU_DEST_W-1:0] m_record_dest;
  logic [BRU_SEQ_W-1:0] m_record_seq;
  logic [BRU_SLOT_W-1:0] m_record_slot;
  logic [BRU_LEN_W-1:0] m_record_length;
  logic s_wbuf_room;
  logic m_frame_data_valid;
  logic m_frame_data_ready;
  logic [BRU_DATA_W-1:0] m_frame_data;
  logic m_frame_data_last;
  logic m_frame_desc_valid;
  logic m_frame_desc_ready;
  logic [BRU_DATA_W-1:0] m_frame_desc;
  logic [BRU_PORT_W-1:0] m_frame_port;

  bru_splicer dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_cut_valid         (s_cut_valid),
      .s_cut_ready         (s_cut_ready),
      .s_cut_dest          (s_cut_dest),
      .m_cut_done_valid    (m_cut_done_valid),
      .m_cut_done_ok       (m_cut_done_ok),
      .m_cut_done_dest     (m_cut_done_dest),
      .m_cut_done_length   (m_cut_done_length),
      .s_link_dest_ready   (s_link_dest_ready),
      .s_link_stream_ready (s_link_stream_ready),
      .s_link_stream_dest  (s_link_stream_dest),
      .m_link_cut_valid    (m_link_cut_valid),
      .m_link_cut_ready    (m_link_cut_ready),
      .m_link_cut_stream   (m_link_cut_stream),
      .s_link_frag_valid   (s_link_frag_valid),
      .s_link_frag_length  (s_link_frag_length),
      .s_link_frag_first   (s_link_frag_first),
      .s_link_frag_last    (s_link_frag_last),
      .s_link_frag_trunc   (s_link_frag_trunc),
      .s_link_frag_error   (s_link_frag_error),
      .s_link_frag_shift   (s_link_frag_shift),
      .s_link_data_valid   (s_link_data_valid),
      .s_link_data_ready   (s_link_data_ready),
      .s_link_data         (s_link_data),
      .s_link_data_last    (s_link_data_last),
      .m_alloc_valid       (m_alloc_valid),
      .m_alloc_ready       (m_alloc_ready),
      .m_alloc_dest        (m_alloc_dest),
      .s_alloc_rsp_valid   (s_alloc_rsp_valid),
      .s_alloc_rsp_ok      (s_alloc_rsp_ok),
      .s_alloc_rsp_slot    (s_alloc_rsp_slot),
      .m_alloc_cancel_valid(m_alloc_cancel_valid),
      .m_alloc_cancel_slot (m_alloc_cancel_slot),
      .m_reserve_valid     (m_reserve_valid),
      .m_reserve_ready     (m_reserve_ready),
      .m_reserve_dest      (m_reserve_dest),
      .s_reserve_rsp_valid (s_reserve_rsp_valid),
      .s_reserve_rsp_ok    (s_reserve_rsp_ok),
      .s_reserve_rsp_seq   (s_reserve_rsp_seq),
      .s_reserve_rsp_epoch (s_reserve_rsp_epoch),
      .s_reserve_rsp_pos   (s_reserve_rsp_pos),
      .m_record_valid      (m_record_valid),
      .m_record_ready      (m_record_ready),
      .m_record_dest       (m_record_dest),
      .m_record_seq        (m_record_seq),
      .m_record_slot       (m_record_slot),
      .m_record_length     (m_record_length),
      .s_wbuf_room         (s_wbuf_room),
      .m_frame_data_valid  (m_frame_data_valid),
      .m_frame_data_ready  (m_frame_data_ready),
      .m_frame_data        (m_frame_data),
      .m_frame_data_last   (m_frame_data_last),
      .m_frame_desc_valid  (m_frame_desc_valid),
      .m_frame_desc_ready  (m_frame_desc_ready),
      .m_frame_desc        (m_frame_desc),
      .m_frame_port        (m_frame_port)
  );

  // TRAFFIC SETTINGS
  // Chances are in percent per cycle unless named otherwise.
  int unsigned seed;
  bit seeded = 1'b0;
  int cycle = 0;
  bit generating;
  bit whole_events;  // events are staged whole, else they arrive over time
  int event_mode;  // length mix, see pick_length
  int p_event;
  int p_rebind;  // an event is bound to another destination
  int p_cut_ready;
  int p_data_valid;
  int p_data_ready;
  int p_desc_ready;
  int p_record_ready;
  int p_alloc_ready;
  int p_reserve_ready;
  int p_alloc_refuse;
  int p_reserve_refuse;
  int p_request;
  int p_probe;  // a scheduler asks for a destination with nothing ready
  int p_drain;  // write buffer drains a word or two
  int p_room_drop;  // per mille, room is held low for a while
  int p_carry;  // an event whose payload sum needs the final end-around carry
  int sched_limit;  // requests in flight per destination
  int alloc_latency;
  int reserve_latency;
  int frag_latency;
  int payload_sizes[$];
  int active_dests[$];
  bit dest_active[DESTS];
  int dest_port[DESTS];
  int stream_bound_dest[STREAMS];
  bit stream_in_use[STREAMS];
  int reset_countdown = 8;

  // exact round-robin check for one destination whose streams are always ready
  bit fair_exact;
  int fair_dest;
  int fair_streams[$];
  int fair_last;
  int fair_cuts;

  // MODEL STATE
  splice_event stream_events[STREAMS][$];
  int stream_hold[STREAMS];  // first cycle the stream may show ready again after a cut
  int stream_event_count[STREAMS];  // events whose last fragment was cut
  fragment link_fragments[LINKS][$];
  fragment expected[STREAMS][$];
  bit next_dest_ready[DESTS];

  int sched_outstanding[DESTS];
  bit sched_no_ready[DESTS];  // no frame-ready stream at some cycle since the request was taken
  int sched_pointer[PORTS];

  pending_response alloc_pending[$];
  pending_response reserve_pending[$];
  int alloc_granted[$];  // granted slots not yet paired with a sequence request
  int slot_free[$];
  int slot_dest[int];  // slots granted and not yet recorded or cancelled
  bit cancel_expected[int];
  int release_slot[$];
  int release_due[$];
  reservation reserved[DESTS][$];
  int alloc_refused[DESTS];
  int reserve_refused[DESTS];
  int dest_next_seq[DESTS];
  int dest_epoch[DESTS];
  int dest_region[DESTS];
  int dest_region_mask[DESTS];

  logic [BRU_DATA_W-1:0] frame_words[$];
  bit frame_lasts[$];
  int frame_port_seen;
  int done_length[DESTS][$];
  frame_record desc_records[$];
  frame_record port_records[$];
  int wbuf_used;
  int room_low_until;

  // fairness among the streams of a destination
  bit fair_waiting[STREAMS];
  int fair_waiting_dest[STREAMS];
  int fair_skips[STREAMS][STREAMS];

  // STATISTICS
  int errors = 0;
  string first_error = "";
  int frames = 0;
  longint payload_bytes = 0;
  int empty_frames = 0;
  int multiple_events = 0;
  int shifted_frames = 0;
  int extra_word_frames = 0;
  int trunc_frames = 0;
  int error_frames = 0;
  int zero_sum_frames = 0;
  int ones_sum_frames = 0;
  int refusals_none = 0;
  int refusals_alloc = 0;
  int refusals_reserve = 0;
  int cancels = 0;
  int resets = 0;
  int stalls_seen = 0;
  int rebinds = 0;
  int carry_events = 0;
  int forward_hits = 0;
  int hazard_waits = 0;
  int flush_meets_first = 0;
  int credit_waits = 0;
  int frame_place_waits = 0;
  bit probe;
  int probe_request;
  int probe_alloc;
  int probe_reserve;
  int probe_cut;
  int probe_done;
  int probe_word;
  int probe_payload;
  int probe_desc;
  bit measure;
  int measure_last_desc;
  int measure_frames;
  longint measure_cycles;
  int measure_max;
  int measure_counted;

  function automatic void fail(string message);
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
    if (errors <= 20) begin
      $display("cycle %0d ERROR %s", cycle, message);
    end
  endfunction

  function automatic int chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // EVENT SOURCE
  function automatic int pick_length(int payload_size);
    int pick = $urandom_range(99);
    case (event_mode)
      1: return 8192;
      2: begin
        if (pick < 30) return 0;
        if (pick < 50) return payload_size * $urandom_range(2, 1);
        if (pick < 60) return payload_size + 1;
        return $urandom_range(2 * payload_size, 1);
      end
      default: begin
        if (pick < 6) return 0;
        if (pick < 18) return payload_size * $urandom_range(3, 1);
        if (pick < 26) return payload_size + 1;
        if (pick < 32) return payload_size - 1;
        if (pick < 44) return $urandom_range(64, 1);
        return $urandom_range(3 * payload_size, 1);
      end
    endcase
  endfunction

  function automatic void add_event(int stream);
    splice_event event_item = new();
    int fill = $urandom_range(99);
    event_item.payload_size = payload_sizes[$urandom_range(payload_sizes.size()-1)];
    if (chance(p_rebind)) begin
      stream_bound_dest[stream] = active_dests[$urandom_range(active_dests.size()-1)];
      rebinds++;
    end
    event_item.dest = stream_bound_dest[stream];
    event_item.truncated = chance(3);
    event_item.error = chance(3);
    if (chance(p_carry)) begin
      // Words 0 to m-2 sum to 0xFFFF each and the last word to m-2, so a one-fragment payload
      // sums to (m-2) * 0x10000 + 0xFFFF and its fold needs the end-around carry.
      int words = $urandom_range(9, 3);
      event_item.length = words * WORD_BYTES;
      event_item.data   = new[event_item.length];
      foreach (event_item.data[i]) event_item.data[i] = 8'h00;
      for (int word = 0; word < words - 1; word++) begin
        event_item.data[word*WORD_BYTES]   = 8'hff;
        event_item.data[word*WORD_BYTES+1] = 8'hff;
      end
      event_item.data[(words-1)*WORD_BYTES+1] = 8'(words - 2);
      carry_events++;
    end else begin
      event_item.length = pick_length(event_item.payload_size);
      event_item.data   = new[event_item.length];
      foreach (event_item.data[i]) begin
        event_item.data[i] = (fill < 3) ? 8'h00 : (fill < 6) ? 8'hff : 8'($urandom);
      end
    end
    event_item.arrived = whole_events ? event_item.length : 0;
    event_item.sent = 0;
    stream_events[stream].push_back(event_item);
  endfunction

  function automatic void generate_events();
    int stream;
    if (!generating) return;
    for (int link = 0; link < LINKS; link++) begin
      if (chance(p_event)) begin
        stream = link * LINK_STREAMS + $urandom_range(LINK_STREAMS - 1);
        if (stream_in_use[stream] && stream_events[stream].size() < STREAM_EVENTS) begin
          add_event(stream);
        end
      end
      // bytes arrive for one stream of the link
      stream = link * LINK_STREAMS + $urandom_range(LINK_STREAMS - 1);
      foreach (stream_events[stream][i]) begin
        splice_event event_item = stream_events[stream][i];
        if (event_item.arrived < event_item.length) begin
          event_item.arrived += $urandom_range(96, 8);
          if (event_item.arrived > event_item.length) event_item.arrived = event_item.length;
          break;
        end
      end
    end
  endfunction

  // INGRESS LINKS
  function automatic bit stream_ready_now(int stream);
    splice_event head;
    if (stream_events[stream].size() == 0 || cycle < stream_hold[stream]) return 1'b0;
    head = stream_events[stream][0];
    return head.arrived == head.length || head.arrived - head.sent >= head.payload_size;
  endfunction

  function automatic void take_cut(int link, int stream);
    splice_event event_item;
    fragment frag;
    int base;
    int position;
    if (!s_link_stream_ready[stream]) begin
      fail($sformatf("cut of stream %0d, which is not frame-ready", stream));
      return;
    end
    event_item = stream_events[stream][0];
    frag = new();
    frag.stream = stream;
    frag.dest = event_item.dest;
    frag.event_number = stream_event_count[stream];
    frag.offset = event_item.sent;
    frag.payload_size = event_item.payload_size;
    if (event_item.arrived == event_item.length &&
        event_item.length - event_item.sent < event_item.payload_size) begin
      frag.length = event_item.length - event_item.sent;
    end else begin
      frag.length = event_item.payload_size;
    end
    frag.first = event_item.sent == 0;
    frag.last = event_item.sent + frag.length == event_item.length;
    frag.truncated = frag.last && event_item.truncated;
    frag.error = frag.last && event_item.error;
    frag.shift = frag.offset % 8;
    frag.words = (frag.shift + frag.length + WORD_BYTES - 1) / WORD_BYTES;
    frag.word = new[frag.words];
    base = frag.offset - frag.shift;
    for (int j = 0; j < frag.words; j++) begin
      for (int b = 0; b < WORD_BYTES; b++) begin
        position = base + j * WORD_BYTES + b;
        frag.word[j][b*8+:8] = (position < event_item.length) ? event_item.data[position] :
            8'($urandom);
      end
    end
    frag.payload = new[frag.length];
    foreach (frag.payload[i]) frag.payload[i] = event_item.data[frag.offset+i];
    frag.emit_cycle = cycle + $urandom_range(frag_latency - 1);
    frag.emitted = 1'b0;
    frag.word_index = 0;
    event_item.sent += frag.length;
    if (frag.last) begin
      void'(stream_events[stream].pop_front());
      stream_event_count[stream]++;
    end
    stream_hold[stream] = cycle + $urandom_range(3, 1);
    link_fragments[link].push_back(frag);
    expected[stream].push_back(frag);
    note_cut(stream, frag.dest);
  endfunction

  function automatic void observe_links();
    for (int link = 0; link < LINKS; link++) begin
      if (m_link_cut_valid[link] && m_link_cut_ready[link]) begin
        if (probe && probe_cut < 0) probe_cut = cycle;
        take_cut(link, link * LINK_STREAMS + int'(m_link_cut_stream));
      end
      if (s_link_data_valid[link] && s_link_data_ready[link]) begin
        fragment frag = link_fragments[link][0];
        if (probe && probe_word < 0) probe_word = cycle;
        frag.word_index++;
        if (frag.word_index == frag.words) void'(link_fragments[link].pop_front());
      end
    end
  endfunction

  function automatic void drive_links();
    bit [LINKS*DESTS-1:0] dest_ready;
    for (int dest = 0; dest < DESTS; dest++) next_dest_ready[dest] = 1'b0;
    dest_ready = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      bit ready = stream_ready_now(stream);
      s_link_stream_ready[stream] <= ready;
      if (stream_events[stream].size() != 0) begin
        int dest = stream_events[stream][0].dest;
        s_link_stream_dest[stream*BRU_DEST_W+:BRU_DEST_W] <= BRU_DEST_W'(dest);
        if (ready) begin
          next_dest_ready[dest] = 1'b1;
          dest_ready[(stream/LINK_STREAMS)*DESTS+dest] = 1'b1;
        end
      end
    end
    s_link_dest_ready <= dest_ready;

    for (int link = 0; link < LINKS; link++) begin
      fragment frag;
      // descriptors in cut order
      s_link_frag_valid[link] <= 1'b0;
      foreach (link_fragments[link][i]) begin
        frag = link_fragments[link][i];
        if (!frag.emitted) begin
          if (frag.emit_cycle <= cycle) begin
            frag.emitted = 1'b1;
            frag.seen_cycle = cycle;
            s_link_frag_valid[link] <= 1'b1;
            s_link_frag_length[link*BRU_LEN_W+:BRU_LEN_W] <= BRU_LEN_W'(frag.length);
            s_link_frag_first[link] <= frag.first;
            s_link_frag_last[link] <= frag.last;
            s_link_frag_trunc[link] <= frag.truncated;
            s_link_frag_error[link] <= frag.error;
            s_link_frag_shift[link*3+:3] <= 3'(frag.shift);
          end
          break;
        end
      end
      while (link_fragments[link].size() != 0 && link_fragments[link][0].emitted &&
             link_fragments[link][0].words == 0) begin
        void'(link_fragments[link].pop_front());
      end

      // data words after their descriptor
      if (!(s_link_data_valid[link] && !s_link_data_ready[link])) begin
        s_link_data_valid[link] <= 1'b0;
        if (link_fragments[link].size() != 0) begin
          frag = link_fragments[link][0];
          if (frag.emitted && frag.seen_cycle < cycle && chance(p_data_valid)) begin
            s_link_data_valid[link] <= 1'b1;
            s_link_data[link*BRU_DATA_W+:BRU_DATA_W] <= frag.word[frag.word_index];
            s_link_data_last[link] <= frag.word_index == frag.words - 1;
          end
        end
      end

      m_link_cut_ready[link] <= link_fragments[link].size() < LINK_QUEUE && chance(p_cut_ready);
    end
  endfunction

  // PORT SCHEDULERS
  function automatic bit dest_ready_seen(int dest);
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (s_link_stream_ready[stream] &&
          int'(s_link_stream_dest[stream*BRU_DEST_W+:BRU_DEST_W]) == dest) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void take_result(int port);
    int dest = int'(m_cut_done_dest);
    int length = int'(m_cut_done_length);
    if (dest_port[dest] != port) begin
      fail($sformatf("result for destination %0d on port %0d, which does not serve it", dest, port
           ));
    end
    if (sched_outstanding[dest] == 0) begin
      fail($sformatf("result for destination %0d with no request", dest));
      return;
    end
    sched_outstanding[dest]--;
    if (m_cut_done_ok) begin
      if (probe && probe_done < 0) probe_done = cycle;
      done_length[dest].push_back(length);
    end else begin
      if (length != 0) fail($sformatf("refusal for destination %0d with length %0d", dest, length));
      if (alloc_refused[dest] != 0) begin
        alloc_refused[dest]--;
        refusals_alloc++;
      end else if (reserve_refused[dest] != 0) begin
        reserve_refused[dest]--;
        refusals_reserve++;
      end else begin
        refusals_none++;
        // With several requests of one destination in flight a refusal cannot be told apart.
        if (sched_limit == 1 && !sched_no_ready[dest]) begin
          fail($sformatf(
               "refusal for destination %0d, which had a frame-ready stream throughout", dest));
        end
      end
    end
  endfunction

  function automatic void observe_schedulers();
    for (int dest = 0; dest < DESTS; dest++) begin
      if (sched_outstanding[dest] != 0 && !dest_ready_seen(dest)) sched_no_ready[dest] = 1'b1;
    end
    for (int port = 0; port < PORTS; port++) begin
      if (s_cut_valid[port] && s_cut_ready[port]) begin
        int dest = int'(s_cut_dest[port*BRU_DEST_W+:BRU_DEST_W]);
        if (probe && probe_request < 0) probe_request = cycle;
        sched_outstanding[dest]++;
        sched_no_ready[dest] = !dest_ready_seen(dest);
      end
      if (m_cut_done_valid[port]) take_result(port);
    end
  endfunction

  function automatic void drive_schedulers();
    for (int port = 0; port < PORTS; port++) begin
      if (s_cut_valid[port] && !s_cut_ready[port]) continue;
      s_cut_valid[port] <= 1'b0;
      if (!chance(p_request)) continue;
      for (int step = 1; step <= DESTS; step++) begin
        int dest = (sched_pointer[port] + step) % DESTS;
        if (!dest_active[dest] || dest_port[dest] != port ||
            sched_outstanding[dest] >= sched_limit) begin
          continue;
        end
        if (next_dest_ready[dest] || chance(p_probe)) begin
          s_cut_valid[port] <= 1'b1;
          s_cut_dest[port*BRU_DEST_W+:BRU_DEST_W] <= BRU_DEST_W'(dest);
          sched_pointer[port] = dest;
          break;
        end
      end
    end
  endfunction

  // FAIRNESS
  // While a stream stays frame-ready for its destination, no other stream of that destination
  // may be cut twice. This holds with one request per destination in flight, as the schedulers
  // keep it; with several, a cut counted here may come from a choice made before the wait began.
  function automatic void track_waiting();
    for (int stream = 0; stream < STREAMS; stream++) begin
      int dest = int'(s_link_stream_dest[stream*BRU_DEST_W+:BRU_DEST_W]);
      if (!s_link_stream_ready[stream] ||
          (fair_waiting[stream] && fair_waiting_dest[stream] != dest)) begin
        fair_waiting[stream] = 1'b0;
      end else if (!fair_waiting[stream]) begin
        fair_waiting[stream] = 1'b1;
        fair_waiting_dest[stream] = dest;
        for (int other = 0; other < STREAMS; other++) fair_skips[stream][other] = 0;
      end
    end
  endfunction

  function automatic void note_cut(int stream, int dest);
    for (int waiting = 0; waiting < STREAMS; waiting++) begin
      if (sched_limit == 1 && waiting != stream && fair_waiting[waiting] &&
          fair_waiting_dest[waiting] == dest) begin
        fair_skips[waiting][stream]++;
        if (fair_skips[waiting][stream] >= 2) begin
          fail($sformatf(
               "destination %0d: stream %0d cut twice while stream %0d stayed ready",
               dest,
               stream,
               waiting
               ));
        end
      end
    end
    fair_waiting[stream] = 1'b0;
    if (fair_exact && dest == fair_dest) begin
      if (fair_last >= 0) begin
        int next = -1;
        foreach (fair_streams[i]) begin
          if (fair_streams[i] > fair_last && (next < 0 || fair_streams[i] < next)) begin
            next = fair_streams[i];
          end
        end
        if (next < 0) begin
          foreach (fair_streams[i]) begin
            if (next < 0 || fair_streams[i] < next) next = fair_streams[i];
          end
        end
        if (stream != next) begin
          fail($sformatf(
               "destination %0d: stream %0d cut after stream %0d, round robin gives %0d",
               dest,
               stream,
               fair_last,
               next
               ));
        end
      end
      fair_last = stream;
      fair_cuts++;
    end
  endfunction

  // SLOT ALLOCATOR AND WINDOW TRACKER
  function automatic void observe_reservations();
    if (m_alloc_valid && m_alloc_ready) begin
      pending_response request = new();
      if (probe && probe_alloc < 0) probe_alloc = cycle;
      request.dest = int'(m_alloc_dest);
      request.due  = cycle + $urandom_range(alloc_latency - 1);
      alloc_pending.push_back(request);
    end
    if (m_reserve_valid && m_reserve_ready) begin
      if (alloc_granted.size() == 0) begin
        fail("sequence request without a granted slot");
      end else begin
        pending_response request = new();
        if (probe && probe_reserve < 0) probe_reserve = cycle;
        request.dest = int'(m_reserve_dest);
        request.slot = alloc_granted.pop_front();
        request.due  = cycle + $urandom_range(reserve_latency - 1);
        if (slot_dest[request.slot] != request.dest) begin
          fail($sformatf(
               "sequence request for destination %0d, slot %0d was granted to %0d",
               request.dest,
               request.slot,
               slot_dest[request.slot]
               ));
        end
        reserve_pending.push_back(request);
      end
    end
    if (m_alloc_cancel_valid) begin
      int slot = int'(m_alloc_cancel_slot);
      if (!cancel_expected.exists(slot)) begin
        fail($sformatf("cancel of slot %0d, which has no refused reservation", slot));
      end else begin
        cancel_expected.delete(slot);
        slot_dest.delete(slot);
        slot_free.push_back(slot);
        cancels++;
      end
    end
  endfunction

  function automatic void drive_reservations();
    s_alloc_rsp_valid   <= 1'b0;
    s_reserve_rsp_valid <= 1'b0;
    if (alloc_pending.size() != 0 && alloc_pending[0].due <= cycle) begin
      pending_response request = alloc_pending.pop_front();
      bit ok = !chance(p_alloc_refuse) && slot_free.size() != 0;
      s_alloc_rsp_valid <= 1'b1;
      s_alloc_rsp_ok <= ok;
      if (ok) begin
        int index = $urandom_range(slot_free.size() - 1);
        int slot = slot_free[index];
        slot_free.delete(index);
        slot_dest[slot] = request.dest;
        alloc_granted.push_back(slot);
        s_alloc_rsp_slot <= BRU_SLOT_W'(slot);
      end else begin
        alloc_refused[request.dest]++;
        s_alloc_rsp_slot <= BRU_SLOT_W'($urandom);
      end
    end
    if (reserve_pending.size() != 0 && reserve_pending[0].due <= cycle) begin
      pending_response request = reserve_pending.pop_front();
      int dest = request.dest;
      s_reserve_rsp_valid <= 1'b1;
      if (!chance(p_reserve_refuse)) begin
        reservation granted = new();
        granted.dest  = dest;
        granted.slot  = request.slot;
        granted.seq   = dest_next_seq[dest];
        granted.epoch = dest_epoch[dest];
        granted.pos   = dest_region[dest] | (dest_next_seq[dest] & dest_region_mask[dest]);
        dest_next_seq[dest]++;
        reserved[dest].push_back(granted);
        s_reserve_rsp_ok <= 1'b1;
        s_reserve_rsp_seq <= BRU_SEQ_W'(granted.seq);
        s_reserve_rsp_epoch <= BRU_EPOCH_W'(granted.epoch);
        s_reserve_rsp_pos <= BRU_POS_W'(granted.pos);
      end else begin
        reserve_refused[dest]++;
        cancel_expected[request.slot] = 1'b1;
        s_reserve_rsp_ok <= 1'b0;
        s_reserve_rsp_seq <= BRU_SEQ_W'($urandom);
        s_reserve_rsp_epoch <= BRU_EPOCH_W'($urandom);
        s_reserve_rsp_pos <= BRU_POS_W'($urandom);
      end
    end
    while (release_due.size() != 0 && release_due[0] <= cycle) begin
      void'(release_due.pop_front());
      slot_free.push_back(release_slot.pop_front());
    end
    m_alloc_ready   <= chance(p_alloc_ready);
    m_reserve_ready <= chance(p_reserve_ready);
  endfunction

  // FRAME SINK
  function automatic void check_frame();
    logic [BRU_DATA_W-1:0] desc = m_frame_desc;
    int seq = int'(desc[BRU_META_SEQ_LSB+:BRU_SEQ_W]);
    int epoch = int'(desc[BRU_META_EPOCH_LSB+:BRU_EPOCH_W]);
    int dest = int'(desc[BRU_META_DEST_LSB+:BRU_DEST_W]);
    int stream = int'(desc[BRU_META_STREAM_LSB+:BRU_STREAM_W]);
    logic [7:0] flags = desc[BRU_META_FLAGS_LSB+:8];
    int length = int'(desc[BRU_META_LENGTH_LSB+:BRU_LEN_W]);
    int sum = int'(desc[BRU_META_CSUM_LSB+:BRU_CSUM_W]);
    int event_number = int'(desc[BRU_META_EVENT_LSB+:BRU_EVENT_W]);
    int offset = int'(desc[BRU_META_OFFSET_LSB+:BRU_OFFSET_W]);
    int slot = int'(desc[BRU_META_SLOT_LSB+:BRU_SLOT_W]);
    int pos = int'(desc[BRU_META_POS_LSB+:BRU_POS_W]);
    int words = (length + WORD_BYTES - 1) / WORD_BYTES;
    logic [BRU_DATA_W-1:0] spare = desc;
    fragment frag;
    reservation granted;
    frame_record record;
    string name;

    // unused bits are zero, retries included
    spare[BRU_META_SEQ_LSB+:BRU_SEQ_W] = '0;
    spare[BRU_META_EPOCH_LSB+:BRU_EPOCH_W] = '0;
    spare[BRU_META_DEST_LSB+:BRU_DEST_W] = '0;
    spare[BRU_META_STREAM_LSB+:BRU_STREAM_W] = '0;
    spare[BRU_META_FLAGS_LSB+:4] = '0;
    spare[BRU_META_LENGTH_LSB+:BRU_LEN_W] = '0;
    spare[BRU_META_CSUM_LSB+:BRU_CSUM_W] = '0;
    spare[BRU_META_EVENT_LSB+:BRU_EVENT_W] = '0;
    spare[BRU_META_OFFSET_LSB+:BRU_OFFSET_W] = '0;
    spare[BRU_META_SLOT_LSB+:BRU_SLOT_W] = '0;
    spare[BRU_META_POS_LSB+:BRU_POS_W] = '0;
    if (spare != '0) fail($sformatf("descriptor has nonzero spare, flag or retry bits: %h", spare));

    if (frame_words.size() == 0) frame_port_seen = int'(m_frame_port);
    else if (int'(m_frame_port) != frame_port_seen) fail("port changed at the descriptor");
    if (frame_port_seen != dest_port[dest]) begin
      fail($sformatf(
           "frame for destination %0d on port %0d, expected %0d",
           dest,
           frame_port_seen,
           dest_port[dest]
           ));
    end

    if (expected[stream].size() == 0) begin
      fail($sformatf("frame of stream %0d, which has no cut outstanding", stream));
      frame_words.delete();
      frame_lasts.delete();
      return;
    end
    frag = expected[stream].pop_front();
    name = $sformatf("stream %0d event %0d offset %0d", stream, frag.event_number, frag.offset);
    if (dest != frag.dest)
      fail($sformatf("%s: destination %0d, expected %0d", name, dest, frag.dest));
    if (length != frag.length)
      fail($sformatf("%s: length %0d, expected %0d", name, length, frag.length));
    if (flags[BRU_FLAG_FIRST] != frag.first || flags[BRU_FLAG_LAST] != frag.last ||
        flags[BRU_FLAG_TRUNC] != frag.truncated || flags[BRU_FLAG_ERROR] != frag.error) begin
      fail($sformatf(
           "%s: flags %b, expected first %0d last %0d trunc %0d error %0d",
           name,
           flags,
           frag.first,
           frag.last,
           frag.truncated,
           frag.error
           ));
    end
    if (event_number != frag.event_number) begin
      fail($sformatf("%s: event number %0d", name, event_number));
    end
    if (offset != frag.offset) fail($sformatf("%s: offset %0d", name, offset));

    // payload bytes, zero past the length
    if (frame_words.size() != words) begin
      fail($sformatf("%s: %0d payload words for %0d bytes", name, frame_words.size(), length));
    end else begin
      for (int j = 0; j < words; j++) begin
        if (frame_lasts[j] != (j == words - 1))
          fail($sformatf("%s: last flag on word %0d", name, j));
        for (int b = 0; b < WORD_BYTES; b++) begin
          int index = j * WORD_BYTES + b;
          logic [7:0] want = (index < length) ? frag.payload[index] : 8'h00;
          if (frame_words[j][b*8+:8] !== want) begin
            fail(
                $sformatf(
                "%s: payload byte %0d is %h, expected %h", name, index, frame_words[j][b*8+:8], want
                ));
            break;
          end
        end
      end
    end
    if (sum != int'(ones_sum(frag.payload))) begin
      fail($sformatf("%s: payload sum %h, expected %h", name, sum, ones_sum(frag.payload)));
    end

    // slot and sequence number in reservation order
    if (reserved[dest].size() == 0) begin
      fail($sformatf("%s: no sequence number granted to destination %0d", name, dest));
    end else begin
      granted = reserved[dest].pop_front();
      if (seq != granted.seq || epoch != granted.epoch || pos != granted.pos ||
          slot != granted.slot) begin
        fail($sformatf(
             "%s: seq %0d epoch %0d pos %0d slot %0d, expected %0d %0d %0d %0d",
             name,
             seq,
             epoch,
             pos,
             slot,
             granted.seq,
             granted.epoch,
             granted.pos,
             granted.slot
             ));
      end
    end
    if (done_length[dest].size() == 0) begin
      fail($sformatf("%s: frame without a cut result", name));
    end else if (done_length[dest].pop_front() != length) begin
      fail($sformatf("%s: cut result length differs from the frame", name));
    end

    record = new();
    record.dest = dest;
    record.seq = seq;
    record.slot = slot;
    record.length = length;
    desc_records.push_back(record);

    frames++;
    payload_bytes += length;
    if (length == 0) empty_frames++;
    if (frag.last && frag.offset != 0 && frag.length == frag.payload_size) multiple_events++;
    if (frag.shift != 0) shifted_frames++;
    if (frag.words > words) extra_word_frames++;
    if (frag.truncated) trunc_frames++;
    if (frag.error) error_frames++;
    if (length != 0 && sum == 0) zero_sum_frames++;
    if (sum == 16'hffff) ones_sum_frames++;
    if (measure) begin
      if (measure_last_desc >= 0 && length == 1400) begin
        int gap = cycle - measure_last_desc;
        measure_cycles += gap;
        measure_counted++;
        if (gap > measure_max) measure_max = gap;
      end
      measure_last_desc = cycle;
      measure_frames++;
    end
    frame_words.delete();
    frame_lasts.delete();
  endfunction

  function automatic void observe_sink();
    if (m_frame_data_valid && m_frame_data_ready) begin
      if (probe && probe_payload < 0) probe_payload = cycle;
      if (frame_words.size() == 0) frame_port_seen = int'(m_frame_port);
      else if (int'(m_frame_port) != frame_port_seen) fail("port changed inside a frame");
      frame_words.push_back(m_frame_data);
      frame_lasts.push_back(m_frame_data_last);
      wbuf_used++;
    end
    if ((m_frame_data_valid && !m_frame_data_ready) || (m_frame_desc_valid && !m_frame_desc_ready))
      stalls_seen++;
    if (m_frame_desc_valid && m_frame_desc_ready) begin
      if (probe && probe_desc < 0) probe_desc = cycle;
      check_frame();
      wbuf_used++;
    end
    if (m_record_valid && m_record_ready) begin
      frame_record record = new();
      record.dest = int'(m_record_dest);
      record.seq = int'(m_record_seq);
      record.slot = int'(m_record_slot);
      record.length = int'(m_record_length);
      port_records.push_back(record);
    end
    while (desc_records.size() != 0 && port_records.size() != 0) begin
      frame_record from_desc = desc_records.pop_front();
      frame_record from_port = port_records.pop_front();
      if (from_desc.dest != from_port.dest || from_desc.seq != from_port.seq ||
          from_desc.slot != from_port.slot || from_desc.length != from_port.length) begin
        fail($sformatf(
             "record %0d/%0d/%0d/%0d differs from its descriptor %0d/%0d/%0d/%0d",
             from_port.dest,
             from_port.seq,
             from_port.slot,
             from_port.length,
             from_desc.dest,
             from_desc.seq,
             from_desc.slot,
             from_desc.length
             ));
      end
      if (!slot_dest.exists(from_desc.slot)) begin
        fail($sformatf("frame recorded with slot %0d, which is not granted", from_desc.slot));
      end else begin
        slot_dest.delete(from_desc.slot);
        release_slot.push_back(from_desc.slot);
        release_due.push_back(cycle + $urandom_range(60, 10));
      end
    end
    if (wbuf_used > WBUF_WORDS) fail("write buffer overflow: a frame started without room");
  endfunction

  function automatic void drive_sink();
    m_frame_data_ready <= chance(p_data_ready);
    m_frame_desc_ready <= chance(p_desc_ready);
    m_record_ready <= chance(p_record_ready);
    if (wbuf_used != 0 && chance(p_drain)) begin
      wbuf_used -= (wbuf_used > 1) ? $urandom_range(2, 1) : 1;
    end
    if ($urandom_range(999) < p_room_drop) room_low_until = cycle + $urandom_range(200, 1);
    s_wbuf_room <= WBUF_WORDS - wbuf_used >= ROOM_WORDS && cycle >= room_low_until;
  endfunction

  // RESET
  function automatic void reset_models();
    s_cut_valid <= '0;
    s_link_stream_ready <= '0;
    s_link_dest_ready <= '0;
    m_link_cut_ready <= '0;
    s_link_frag_valid <= '0;
    s_link_data_valid <= '0;
    m_alloc_ready <= 1'b0;
    s_alloc_rsp_valid <= 1'b0;
    m_reserve_ready <= 1'b0;
    s_reserve_rsp_valid <= 1'b0;
    m_record_ready <= 1'b0;
    m_frame_data_ready <= 1'b0;
    m_frame_desc_ready <= 1'b0;
    s_wbuf_room <= 1'b0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_events[stream].delete();
      expected[stream].delete();
      stream_hold[stream] = 0;
      stream_event_count[stream] = 0;
      fair_waiting[stream] = 1'b0;
    end
    for (int link = 0; link < LINKS; link++) link_fragments[link].delete();
    for (int dest = 0; dest < DESTS; dest++) begin
      sched_outstanding[dest] = 0;
      reserved[dest].delete();
      done_length[dest].delete();
      alloc_refused[dest]   = 0;
      reserve_refused[dest] = 0;
    end
    alloc_pending.delete();
    reserve_pending.delete();
    alloc_granted.delete();
    slot_dest.delete();
    cancel_expected.delete();
    release_slot.delete();
    release_due.delete();
    slot_free.delete();
    for (int slot = 0; slot < SLOT_POOL; slot++) slot_free.push_back(slot * 171 % 16384);
    frame_words.delete();
    frame_lasts.delete();
    desc_records.delete();
    port_records.delete();
    wbuf_used = 0;
    room_low_until = 0;
    fair_last = -1;
  endfunction

  // COVERAGE OF INNER CASES
  // These counters read the design only to show that the stimulus reaches each case.
  always @(posedge clk) begin
    if (!rst) begin
      if (dut.tag.frame_valid_reg && dut.tag.forward_hit) forward_hits++;
      if ((s_cut_valid & dut.choice.hazard) != 0) hazard_waits++;
      if (dut.realign.flush_reg && dut.realign.arriving) flush_meets_first++;
      if (m_alloc_valid == 1'b0 && dut.reserve.s_choice_valid && dut.reserve.s_choice_found)
        credit_waits++;
      if (dut.tag.issued_valid && !dut.tag.frame_room) frame_place_waits++;
    end
  end

  // CYCLE
  always @(posedge clk) begin
    if (!seeded) begin
      process::self().srandom(seed);
      seeded = 1'b1;
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST splicer FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
    if (reset_countdown > 0) begin
      reset_countdown--;
      rst <= 1'b1;
      reset_models();
      if (reset_countdown == 0) begin
        // First cycle after reset: events already staged and requests already up.
        rst <= 1'b0;
        for (int link = 0; link < LINKS; link++) begin
          int stream = link * LINK_STREAMS + $urandom_range(LINK_STREAMS - 1);
          if (generating && stream_in_use[stream]) add_event(stream);
        end
        drive_links();
        drive_schedulers();
        drive_reservations();
        drive_sink();
      end
    end else begin
      track_waiting();
      observe_links();
      observe_schedulers();
      observe_reservations();
      observe_sink();
      generate_events();
      drive_links();
      drive_schedulers();
      drive_reservations();
      drive_sink();
    end
  end

  // PHASES
  task automatic configure_traffic(int dest_count);
    active_dests.delete();
    for (int dest = 0; dest < DESTS; dest++) begin
      dest_active[dest] = 1'b0;
      dest_port[dest] = $urandom_range(PORTS - 1);
      dest_epoch[dest] = $urandom_range(255);
      dest_next_seq[dest] = $urandom;
      dest_region_mask[dest] = (1 << $urandom_range(9, 6)) - 1;
      dest_region[dest] = dest * 512;
    end
    while (active_dests.size() < dest_count) begin
      int dest = $urandom_range(DESTS - 1);
      if (!dest_active[dest]) begin
        dest_active[dest] = 1'b1;
        active_dests.push_back(dest);
      end
    end
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_in_use[stream] = 1'b1;
      stream_bound_dest[stream] = active_dests[$urandom_range(active_dests.size()-1)];
    end
  endtask

  task automatic set_backpressure(int level);
    p_cut_ready = 100 - level;
    p_data_valid = 100 - level;
    p_data_ready = 100 - level;
    p_desc_ready = 100 - level;
    p_record_ready = 100 - level;
    p_alloc_ready = 100 - level;
    p_reserve_ready = 100 - level;
  endtask

  function automatic bit idle();
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (stream_events[stream].size() != 0 || expected[stream].size() != 0) return 1'b0;
    end
    for (int link = 0; link < LINKS; link++) begin
      if (link_fragments[link].size() != 0) return 1'b0;
    end
    for (int dest = 0; dest < DESTS; dest++) begin
      if (sched_outstanding[dest] != 0) return 1'b0;
    end
    return s_cut_valid == '0 && alloc_pending.size() == 0 && reserve_pending.size() == 0 &&
        desc_records.size() == 0 && port_records.size() == 0;
  endfunction

  // Stops new events, lets every staged event out and checks that nothing is left over.
  task automatic drain(string phase);
    int waited = 0;
    @(negedge clk);
    generating = 1'b0;
    p_probe = 0;
    p_request = 100;
    for (int stream = 0; stream < STREAMS; stream++) begin
      foreach (stream_events[stream][i])
      stream_events[stream][i].arrived = stream_events[stream][i].length;
    end
    while (!idle() && waited < DRAIN_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    if (!idle()) begin
      fail($sformatf("%s: traffic did not drain in %0d cycles", phase, DRAIN_CYCLES));
      return;
    end
    if (slot_dest.size() != 0 || cancel_expected.size() != 0 || alloc_granted.size() != 0) begin
      fail($sformatf(
           "%s: %0d slots granted and neither recorded nor cancelled", phase, slot_dest.size()));
    end
    for (int dest = 0; dest < DESTS; dest++) begin
      if (reserved[dest].size() != 0 || done_length[dest].size() != 0 ||
          alloc_refused[dest] != 0 || reserve_refused[dest] != 0) begin
        fail($sformatf("%s: destination %0d has reservations or results left over", phase, dest));
      end
    end
    if (frame_words.size() != 0) fail($sformatf("%s: payload words without a descriptor", phase));
    $display("%s: %0d frames, %0d bytes, %0d empty, %0d refusals (%0d none, %0d slot, %0d seq)",
             phase, frames, payload_bytes, empty_frames,
             refusals_none + refusals_alloc + refusals_reserve, refusals_none, refusals_alloc,
             refusals_reserve);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic random_phase(string phase, int cycles, int level, int limit, int sizes[$]);
    @(negedge clk);
    configure_traffic($urandom_range(16, 6));
    payload_sizes = sizes;
    whole_events = 1'b0;
    event_mode = 0;
    p_event = 30;
    p_rebind = 10;
    set_backpressure(level);
    p_alloc_refuse = 8;
    p_reserve_refuse = 8;
    p_request = 80;
    p_probe = 5;
    p_drain = 50;
    p_room_drop = 5;
    p_carry = 4;
    sched_limit = limit;
    alloc_latency = 6;
    reserve_latency = 6;
    frag_latency = 5;
    fair_exact = 1'b0;
    generating = 1'b1;
    run(cycles);
    drain(phase);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("seed %0d", seed);
    generating = 1'b0;
    measure = 1'b0;
    fair_exact = 1'b0;
    configure_traffic(8);
    payload_sizes = '{1400};
    set_backpressure(0);
    p_request = 0;
    p_carry = 0;
    sched_limit = 1;
    frag_latency = 1;
    alloc_latency = 1;
    reserve_latency = 1;
    wait (reset_countdown == 0);

    // LATENCY OF ONE CUT THROUGH AN IDLE UNIT
    // Responders answer in the cycle after each request and the ingress sends the descriptor
    // in the cycle after the cut, then the data.
    @(negedge clk);
    configure_traffic(1);
    for (int stream = 0; stream < STREAMS; stream++) stream_in_use[stream] = 1'b0;
    stream_in_use[21] = 1'b1;
    stream_bound_dest[21] = active_dests[0];
    payload_sizes = '{1400};
    whole_events = 1'b1;
    event_mode = 0;
    p_rebind = 0;
    p_carry = 0;
    set_backpressure(0);
    p_alloc_refuse = 0;
    p_reserve_refuse = 0;
    p_probe = 0;
    p_drain = 100;
    p_room_drop = 0;
    probe_request = -1;
    probe_alloc = -1;
    probe_reserve = -1;
    probe_cut = -1;
    probe_done = -1;
    probe_word = -1;
    probe_payload = -1;
    probe_desc = -1;
    probe = 1'b1;
    add_event(21);
    stream_events[21][0].length = 100;
    stream_events[21][0].arrived = 100;
    stream_events[21][0].data = new[100];
    p_request = 100;
    while (probe_desc < 0) @(negedge clk);
    probe = 1'b0;
    $display("latency from the request: slot request %0d, sequence request %0d, ingress cut %0d,",
             probe_alloc - probe_request, probe_reserve - probe_request, probe_cut - probe_request);
    $display("  cut result %0d, first data word taken %0d, first payload word %0d, descriptor %0d",
             probe_done - probe_request, probe_word - probe_request, probe_payload - probe_request,
             probe_desc - probe_request);
    drain("latency");

    // ONE STREAM CUT AGAIN BEFORE ITS LAST DESCRIPTOR IS IN
    // Late fragment descriptors and several requests per destination put frames of one stream
    // into the tag stage on consecutive cycles.
    @(negedge clk);
    configure_traffic(1);
    for (int stream = 0; stream < STREAMS; stream++) stream_in_use[stream] = 1'b0;
    stream_in_use[9] = 1'b1;
    stream_bound_dest[9] = active_dests[0];
    payload_sizes = '{64};
    whole_events = 1'b1;
    event_mode = 2;
    p_event = 100;
    p_rebind = 0;
    set_backpressure(0);
    p_alloc_refuse = 0;
    p_reserve_refuse = 0;
    p_request = 100;
    p_probe = 0;
    p_drain = 100;
    sched_limit = 3;
    alloc_latency = 1;
    reserve_latency = 1;
    frag_latency = 16;
    generating = 1'b1;
    for (int step = 0; step < 4000; step++) begin
      @(negedge clk);
      if (stream_events[9].size() < 3) add_event(9);
    end
    drain("repeat");

    // MIXED TRAFFIC WITH BACK-PRESSURE AND REFUSALS
    random_phase("mixed", 25000, 30, 1,
                 '{64, 65, 100, 203, 256, 333, 511, 777, 1000, 1400, 1401, 1999});

    // SMALL AND EMPTY EVENTS
    @(negedge clk);
    configure_traffic(8);
    payload_sizes = '{64, 71, 96, 129};
    whole_events = 1'b1;
    event_mode = 2;
    p_event = 60;
    p_rebind = 5;
    set_backpressure(10);
    p_alloc_refuse = 3;
    p_reserve_refuse = 3;
    p_request = 100;
    p_probe = 2;
    p_drain = 60;
    p_room_drop = 0;
    p_carry = 4;
    sched_limit = 3;
    alloc_latency = 3;
    reserve_latency = 3;
    frag_latency = 12;
    generating = 1'b1;
    run(12000);
    drain("small");

    // RESET UNDER TRAFFIC
    for (int round = 0; round < 3; round++) begin
      @(negedge clk);
      configure_traffic(10);
      payload_sizes = '{64, 200, 1400, 1401};
      whole_events = 1'b0;
      event_mode = 0;
      p_event = 40;
      set_backpressure(20);
      p_alloc_refuse = 5;
      p_reserve_refuse = 5;
      p_request = 90;
      p_probe = 5;
      p_drain = 55;
      p_room_drop = 2;
      p_carry = 2;
      sched_limit = 1;
      alloc_latency = 4;
      reserve_latency = 4;
      frag_latency = 3;
      generating = 1'b1;
      run($urandom_range(6000, 2000));
      @(negedge clk);
      reset_countdown = $urandom_range(10, 3);
      resets++;
      wait (reset_countdown == 0);
      run($urandom_range(4000, 1000));
      drain($sformatf("reset %0d", round));
    end

    // ROUND-ROBIN ORDER AMONG THE STREAMS OF ONE DESTINATION
    @(negedge clk);
    configure_traffic(6);
    fair_dest = active_dests[0];
    fair_streams = '{3, 17, 18, 40, 63};
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (stream_bound_dest[stream] == fair_dest) begin
        stream_bound_dest[stream] = active_dests[1];
      end
    end
    foreach (fair_streams[i]) stream_bound_dest[fair_streams[i]] = fair_dest;
    payload_sizes = '{256, 300};
    whole_events = 1'b1;
    event_mode = 0;
    p_event = 30;
    p_rebind = 0;
    set_backpressure(20);
    p_alloc_refuse = 0;
    p_reserve_refuse = 0;
    p_request = 100;
    p_probe = 0;
    p_drain = 90;
    p_room_drop = 0;
    p_carry = 0;
    sched_limit = 1;
    fair_exact = 1'b1;
    fair_last = -1;
    fair_cuts = 0;
    generating = 1'b1;
    for (int step = 0; step < 8000; step++) begin
      @(negedge clk);
      foreach (fair_streams[i]) begin
        if (stream_events[fair_streams[i]].size() < 2) add_event(fair_streams[i]);
      end
    end
    fair_exact = 1'b0;
    drain("round robin");
    $display("round robin: %0d cuts of destination %0d over %0d streams in order", fair_cuts,
             fair_dest, fair_streams.size());
    if (fair_cuts < 50) fail("round robin: too few cuts of the checked destination");

    // JUMBO PAYLOADS
    random_phase("jumbo", 15000, 15, 2, '{8940, 8933, 4097, 2048});

    // THROUGHPUT: 1,400-BYTE FRAMES FROM 8,192-BYTE EVENTS, NO BACK-PRESSURE
    @(negedge clk);
    configure_traffic(8);
    for (int stream = 0; stream < STREAMS; stream++) stream_in_use[stream] = 1'b0;
    for (int index = 0; index < 16; index++) begin
      int stream = (index % LINKS) * LINK_STREAMS + index / LINKS;
      stream_in_use[stream] = 1'b1;
      stream_bound_dest[stream] = active_dests[index%8];
    end
    foreach (active_dests[i]) dest_port[active_dests[i]] = i % PORTS;
    payload_sizes = '{1400};
    whole_events = 1'b1;
    event_mode = 1;
    p_event = 100;
    p_rebind = 0;
    set_backpressure(0);
    p_alloc_refuse = 0;
    p_reserve_refuse = 0;
    p_request = 100;
    p_probe = 0;
    p_drain = 100;
    p_room_drop = 0;
    p_carry = 0;
    sched_limit = 1;
    alloc_latency = 2;
    reserve_latency = 2;
    frag_latency = 1;
    generating = 1'b1;
    run(2000);
    measure_last_desc = -1;
    measure_frames = 0;
    measure_cycles = 0;
    measure_counted = 0;
    measure_max = 0;
    measure = 1'b1;
    while (measure_frames < 300) @(negedge clk);
    measure = 1'b0;
    drain("throughput");
    if (measure_counted == 0) begin
      fail("throughput: no 1,400-byte frames measured");
    end else begin
      $display(
          "throughput: %0d frames of 1400 bytes, %0.2f cycles per frame on average, %0d at most",
          measure_counted, real'(measure_cycles) / measure_counted, measure_max);
      if (measure_max > FRAME_CYCLES_1400) begin
        fail($sformatf("throughput: a 1,400-byte frame took %0d cycles", measure_max));
      end
    end

    $display("coverage: %0d shifted, %0d with an extra data word, %0d exact-multiple events,",
             shifted_frames, extra_word_frames, multiple_events);
    $display("          %0d truncated, %0d error, %0d zero sums, %0d all-ones sums, %0d cancels,",
             trunc_frames, error_frames, zero_sum_frames, ones_sum_frames, cancels);
    $display("          %0d rebinds, %0d stalled output cycles, %0d resets, %0d carry events,",
             rebinds, stalls_seen, resets, carry_events);
    $display("          %0d stream state forwards, %0d request hazard waits, %0d flushes",
             forward_hits, hazard_waits, flush_meets_first);
    $display("          meeting a first word, %0d credit waits, %0d frame place waits",
             credit_waits, frame_place_waits);
    // CASES THE STIMULUS MUST REACH
    begin
      string missing = "";
      if (shifted_frames == 0) missing = {missing, " shifted"};
      if (extra_word_frames == 0) missing = {missing, " extra-word"};
      if (multiple_events == 0) missing = {missing, " exact-multiple"};
      if (empty_frames == 0) missing = {missing, " empty"};
      if (cancels == 0) missing = {missing, " cancel"};
      if (refusals_none == 0) missing = {missing, " no-stream"};
      if (refusals_alloc == 0) missing = {missing, " slot-refused"};
      if (refusals_reserve == 0) missing = {missing, " sequence-refused"};
      if (zero_sum_frames == 0) missing = {missing, " zero-sum"};
      if (carry_events == 0) missing = {missing, " carry"};
      if (forward_hits == 0) missing = {missing, " forward"};
      if (hazard_waits == 0) missing = {missing, " hazard"};
      if (flush_meets_first == 0) missing = {missing, " flush"};
      if (credit_waits == 0) missing = {missing, " credit"};
      if (frame_place_waits == 0) missing = {missing, " frame-place"};
      if (missing != "") fail({"cases never reached:", missing});
    end
    if (errors == 0) $display("TEST splicer PASS");
    else $display("TEST splicer FAIL %s", first_error);
    $finish;
  end

endmodule
