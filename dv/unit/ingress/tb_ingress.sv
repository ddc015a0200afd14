// Unit test of bru_ingress against a model of event framing, with a cutting consumer.

module tb_ingress;

  localparam int STREAMS = 16;
  localparam int LINK = 2;
  localparam int PAGES = 256;
  localparam int DESTS = 32;
  localparam int REACTION = 16;  // the source's last beat leaves this many cycles after XOFF rose
  localparam int SKID = 176;  // skid allowance for that reaction and the ingress pipeline
  localparam int HYSTERESIS = 256;
  localparam int HISTORY = 32;
  localparam int MAX_CYCLES = 3000000;
  localparam int MIN_PAYLOAD = 64;
  localparam int MAX_PAYLOAD = 8940;

  localparam int KIND_OK = 0;
  localparam int KIND_TUSER = 1;
  localparam int KIND_FRAME_MID = 2;  // partial TKEEP on a beat that is not last
  localparam int KIND_FRAME_LAST = 3;  // last TKEEP not packed from lane 0
  localparam int KIND_NULL_LAST = 4;  // full beats closed by a last beat with TKEEP all zero

  logic clk = 1'b0;
  logic rst = 1'b1;
  bit   rst_request = 1'b1;  // reset level of the next cycle, changed between clock edges
  always #1 clk = ~clk;
  always @(posedge clk) rst <= rst_request;

  // DUT PORTS
  logic         s_link_tvalid = 1'b0;
  logic         s_link_tready;
  logic [ 63:0] s_link_tdata = '0;
  logic [  7:0] s_link_tkeep = '0;
  logic         s_link_tlast = 1'b0;
  logic [  3:0] s_link_tdest = '0;
  logic         s_link_tuser = 1'b0;
  logic [ 15:0] m_xoff;
  logic [ 13:0] cfg_payload_size = 14'd256;
  logic [ 16:0] cfg_skid_bytes = 17'(SKID);
  logic [ 16:0] cfg_xoff_hysteresis = 17'(HYSTERESIS);
  logic         cfg_stream_we = 1'b0;
  logic [  5:0] cfg_stream_index = '0;
  logic         cfg_stream_enable = 1'b0;
  logic [  4:0] cfg_stream_dest = '0;
  logic [ 16:0] cfg_stream_quota = '0;
  logic [ 15:0] m_stream_ready;
  logic [ 79:0] m_stream_dest;
  logic [ 31:0] m_dest_ready;
  logic         s_cut_valid = 1'b0;
  logic         s_cut_ready;
  logic [  3:0] s_cut_stream = '0;
  logic         m_frag_valid;
  logic [ 13:0] m_frag_length;
  logic         m_frag_first;
  logic         m_frag_last;
  logic         m_frag_trunc;
  logic         m_frag_error;
  logic [  2:0] m_frag_shift;
  logic         m_data_valid;
  logic         m_data_ready = 1'b0;
  logic [255:0] m_data;
  logic         m_data_last;
  logic         m_stat_event;
  logic         m_stat_truncated;
  logic         m_stat_disabled_beat;
  logic         m_stat_framing_error;
  logic         m_stat_tuser_error;
  logic         m_err_quota_overrun;
  logic         m_err_staging_full;
  logic [ 15:0] m_stream_held;

  bru_ingress #(
      .LINK(LINK),
      .STAGING_PAGES(PAGES)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_link_tvalid       (s_link_tvalid),
      .s_link_tready       (s_link_tready),
      .s_link_tdata        (s_link_tdata),
      .s_link_tkeep        (s_link_tkeep),
      .s_link_tlast        (s_link_tlast),
      .s_link_tdest        (s_link_tdest),
      .s_link_tuser        (s_link_tuser),
      .m_xoff              (m_xoff),
      .cfg_payload_size    (cfg_payload_size),
      .cfg_skid_bytes      (cfg_skid_bytes),
      .cfg_xoff_hysteresis (cfg_xoff_hysteresis),
      .cfg_stream_we       (cfg_stream_we),
      .cfg_stream_index    (cfg_stream_index),
      .cfg_stream_enable   (cfg_stream_enable),
      .cfg_stream_dest     (cfg_stream_dest),
      .cfg_stream_quota    (cfg_stream_quota),
      .m_stream_held       (m_stream_held),
      .m_stream_ready      (m_stream_ready),
      .m_stream_dest       (m_stream_dest),
      .m_dest_ready        (m_dest_ready),
      .s_cut_valid         (s_cut_valid),
      .s_cut_ready         (s_cut_ready),
      .s_cut_stream        (s_cut_stream),
      .m_frag_valid        (m_frag_valid),
      .m_frag_length       (m_frag_length),
      .m_frag_first        (m_frag_first),
      .m_frag_last         (m_frag_last),
      .m_frag_trunc        (m_frag_trunc),
      .m_frag_error        (m_frag_error),
      .m_frag_shift        (m_frag_shift),
      .m_data_valid        (m_data_valid),
      .m_data_ready        (m_data_ready),
      .m_data              (m_data),
      .m_data_last         (m_data_last),
      .m_stat_event        (m_stat_event),
      .m_stat_truncated    (m_stat_truncated),
      .m_stat_disabled_beat(m_stat_disabled_beat),
      .m_stat_framing_error(m_stat_framing_error),
      .m_stat_tuser_error  (m_stat_tuser_error),
      .m_err_quota_overrun (m_err_quota_overrun),
      .m_err_staging_full  (m_err_staging_full)
  );

  // ERRORS
  int unsigned errors = 0;
  string first_error = "";
  string case_name = "setup";
  int unsigned case_errors_before = 0;
  string case_first_error = "";
  int unsigned cycle = 0;

  function automatic void fail(string message);
    errors++;
    if (first_error == "") begin
      first_error = {case_name, ": ", message};
    end
    if (case_first_error == "") begin
      case_first_error = message;
    end
    if (errors <= 20) begin
      $display("ERROR cycle %0d %s: %s", cycle, case_name, message);
    end
  endfunction

  // MODEL OBJECTS
  class Event;
    int stream;
    int id;
    byte unsigned sent[$];  // every byte the link event carries
    byte unsigned kept[$];  // bytes the unit must keep
    bit error;
    bit trunc;  // truncated at a framing error or a disable
    bit may_trunc;  // source ignores XOFF, so any beat-aligned prefix may be kept
    bit may_refuse;  // source ignores XOFF with the event queue full, so the event may be refused
    bit deliver;  // the unit must deliver the event
    bit framing;
    int dest;
    int psize;
  endclass

  class Beat;
    logic [63:0] data;
    logic [7:0] keep;
    bit last;
    bit user;
    bit first;
    Event parent;
  endclass

  class Frag;
    int stream;
    int dest;
    int length;
    bit first;
    bit last;
    bit trunc;
    bit error;
    int shift;
    int words;
    int got;
    byte unsigned bytes[$];
  endclass

  // SOURCE STATE
  Beat beat_q[STREAMS][$];
  Beat held_q[STREAMS][$];  // beats kept back by a directed case
  Event expected_q[STREAMS][$];
  bit [STREAMS-1:0] honor_xoff = '1;
  bit [STREAMS-1:0] paused = '0;
  int link_idle_percent = 20;
  int link_gap = 0;  // idle cycles the link keeps after every beat
  int unsigned last_link_cycle = 0;
  Beat inject_beat;  // beat sent in the next cycle whatever the hold
  int cut_force = -1;  // stream cut next, held until accepted
  bit hold = 1'b1;
  logic [STREAMS-1:0] xoff_seen[HISTORY];
  int unsigned beats_sent[STREAMS];
  int unsigned last_beat_cycle[STREAMS];
  int unsigned xoff_rise_beats[STREAMS];  // beats sent when XOFF was first seen high
  int link_candidates[$];
  int link_stream;
  Beat link_beat;

  // CONFIGURATION MODEL
  bit model_enable[STREAMS];
  int model_dest[STREAMS];
  int model_quota[STREAMS];
  int model_psize = 256;
  int next_id = 0;

  // COUNTS
  int unsigned expect_events = 0;
  int unsigned expect_trunc = 0;
  int unsigned expect_framing = 0;
  int unsigned expect_tuser = 0;
  int unsigned expect_disabled = 0;
  int unsigned expect_overrun = 0;  // directed truncations at an overrun
  int unsigned seen_events = 0;
  int unsigned seen_trunc = 0;
  int unsigned seen_may_trunc = 0;
  int unsigned seen_refused = 0;
  int unsigned seen_error = 0;
  int unsigned stat_event = 0;
  int unsigned stat_trunc = 0;
  int unsigned stat_disabled = 0;
  int unsigned stat_framing = 0;
  int unsigned stat_tuser = 0;
  int unsigned stat_err_quota = 0;
  int unsigned stat_err_staging = 0;

  // EVENT BUILDER
  function automatic Event build_event(int stream, int length, int kind, int bad_beat,
                                       int hold_from, bit deliver);
    Event event_new = new;
    int   beats;
    event_new.stream = stream;
    event_new.id = next_id++;
    event_new.deliver = deliver;
    for (int i = 0; i < length; i++) begin
      event_new.sent.push_back(8'($urandom));
    end
    beats = (length == 0) ? 1 : (length + 7) / 8;
    if (kind == KIND_FRAME_MID && beats < 2) begin
      kind = KIND_FRAME_LAST;
    end
    if (kind == KIND_NULL_LAST) begin
      while (event_new.sent.size() % 8 != 0) event_new.sent.push_back(8'($urandom));
      length = event_new.sent.size();
      beats  = length / 8 + 1;
    end
    for (int b = 0; b < beats; b++) begin
      Beat beat = new;
      int  count = (b == beats - 1) ? length - 8 * b : 8;
      beat.data = {$urandom, $urandom};
      for (int i = 0; i < count; i++) begin
        beat.data[8*i+:8] = event_new.sent[8*b+i];
      end
      beat.keep   = 8'((1 << count) - 1);
      beat.last   = (b == beats - 1);
      beat.user   = (kind == KIND_TUSER) && beat.last;
      beat.first  = (b == 0);
      beat.parent = event_new;
      if (kind == KIND_FRAME_MID && b == bad_beat) begin
        beat.keep = 8'h7f >> ($urandom % 8);
      end
      if (kind == KIND_FRAME_LAST && beat.last) begin
        beat.keep = 8'b1010_0000 | 8'($urandom % 16);
      end
      if (hold_from >= 0 && b >= hold_from) begin
        held_q[stream].push_back(beat);
      end else begin
        beat_q[stream].push_back(beat);
      end
    end
    if (kind == KIND_FRAME_MID) begin
      for (int i = 0; i < 8 * bad_beat; i++) begin
        event_new.kept.push_back(event_new.sent[i]);
      end
      event_new.trunc   = 1'b1;
      event_new.framing = 1'b1;
    end else if (kind == KIND_FRAME_LAST) begin
      for (int i = 0; i < 8 * (beats - 1); i++) begin
        event_new.kept.push_back(event_new.sent[i]);
      end
      event_new.trunc   = 1'b1;
      event_new.framing = 1'b1;
    end else begin
      event_new.kept = event_new.sent;
    end
    event_new.error = (kind == KIND_TUSER);
    return event_new;
  endfunction

  function automatic Event send_event(int stream, int length, int kind = KIND_OK, int bad_beat = 0,
                                      int hold_from = -1, bit deliver = 1'b1);
    return build_event(stream, length, kind, bad_beat, hold_from, deliver);
  endfunction

  function automatic void release_held(int stream);
    while (held_q[stream].size() != 0) begin
      beat_q[stream].push_back(held_q[stream].pop_front());
    end
  endfunction

  function automatic int random_length(int psize);
    int pick = $urandom % 100;
    if (pick < 6) return 0;
    if (pick < 8) return 8 * (1 + $urandom % 4);
    if (pick < 16) return psize * (1 + $urandom % 3);
    if (pick < 40) return 1 + $urandom % 64;
    if (pick < 75) return 65 + $urandom % (2 * psize);
    return 2 * psize + $urandom % 1500;
  endfunction

  // The model takes the binding, payload size and enable in force when a beat leaves.
  function automatic void send_beat(Beat beat, int stream);
    s_link_tvalid <= 1'b1;
    s_link_tdata  <= beat.data;
    s_link_tkeep  <= beat.keep;
    s_link_tlast  <= beat.last;
    s_link_tdest  <= 4'(stream);
    s_link_tuser  <= beat.user;
    beats_sent[stream]++;
    last_beat_cycle[stream] = cycle;
    last_link_cycle = cycle;
    if (!model_enable[stream]) begin
      expect_disabled++;
    end
    if (beat.first && beat.parent.deliver) begin
      beat.parent.dest  = model_dest[stream];
      beat.parent.psize = model_psize;
      expected_q[stream].push_back(beat.parent);
      expect_events++;
      if (beat.parent.trunc) expect_trunc++;
      if (beat.parent.framing) expect_framing++;
      if (beat.parent.error) expect_tuser++;
    end
  endfunction

  // LINK SOURCE
  // XOFF is seen REACTION + 1 cycles late, so beats leave up to REACTION cycles after it rose.
  always @(posedge clk) begin
    for (int k = HISTORY - 1; k > 0; k--) begin
      xoff_seen[k] = xoff_seen[k-1];
    end
    xoff_seen[0] = m_xoff;
    cycle++;
    for (int s = 0; s < STREAMS; s++) begin
      if (xoff_seen[0][s] && !xoff_seen[1][s]) begin
        xoff_rise_beats[s] = beats_sent[s];
      end
    end
    if (rst) begin
      for (int s = 0; s < STREAMS; s++) begin
        beat_q[s].delete();
        held_q[s].delete();
      end
    end
    if (inject_beat != null && !rst_request) begin
      send_beat(inject_beat, int'(inject_beat.parent.stream));
      inject_beat = null;
    end else if (rst_request || hold) begin
      s_link_tvalid <= 1'b0;
    end else begin
      link_candidates.delete();
      for (int s = 0; s < STREAMS; s++) begin
        if (beat_q[s].size() != 0 && !paused[s] && !(honor_xoff[s] && xoff_seen[REACTION][s])) begin
          link_candidates.push_back(s);
        end
      end
      if (link_candidates.size() != 0 && ($urandom % 100) >= link_idle_percent &&
          cycle - last_link_cycle > link_gap) begin
        link_stream = link_candidates[$urandom%link_candidates.size()];
        send_beat(beat_q[link_stream].pop_front(), link_stream);
      end else begin
        s_link_tvalid <= 1'b0;
      end
    end
  end

  // CONSUMER
  bit [STREAMS-1:0] cut_block = '0;
  int cut_idle_percent = 30;
  int data_stall_percent = 20;
  int cut_stream_q[$];
  int cut_dest_q[$];
  Frag frag_q[$];
  bit assembling[STREAMS];
  bit accepted;
  bit cut_shown;  // s_cut_stream was chosen in the last cycle and waits for its request
  int cut_candidates[$];
  Frag new_frag;
  Frag data_frag;
  byte unsigned assembled[STREAMS][$];

  function automatic bit same_bytes(byte unsigned seen[$], byte unsigned wanted[$]);
    if (seen.size() != wanted.size()) return 1'b0;
    for (int i = 0; i < seen.size(); i++) begin
      if (seen[i] != wanted[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void finish_event(int stream, Frag frag);
    Event expected;
    int   total = assembled[stream].size();
    bit   prefix_ok;
    expected = expected_q[stream].pop_front();
    seen_events++;
    if (frag.trunc) seen_trunc++;
    if (frag.error) seen_error++;
    // an event refused on a full event queue still gives one empty truncated frame
    if (expected.may_refuse && frag.trunc && total == 0 && frag.first && !frag.error) begin
      seen_refused++;
      return;
    end
    if (frag.length == 0 && total != 0 && (total % expected.psize) != 0) begin
      fail($sformatf(
           "stream %0d event %0d: empty last fragment after %0d bytes", stream, expected.id, total
           ));
    end
    if (frag.error != expected.error) begin
      fail($sformatf(
           "stream %0d event %0d: error flag %0d, expected %0d",
           stream,
           expected.id,
           frag.error,
           expected.error
           ));
    end
    if (expected.may_trunc) begin
      if (frag.trunc) begin
        seen_may_trunc++;
        prefix_ok = (total % 8 == 0) && total <= expected.sent.size();
        for (int i = 0; i < total && prefix_ok; i++) begin
          prefix_ok = assembled[stream][i] == expected.sent[i];
        end
        if (!prefix_ok) begin
          fail($sformatf(
               "stream %0d event %0d: truncated bytes are not a beat prefix", stream, expected.id));
        end
        return;
      end
    end else if (frag.trunc != expected.trunc) begin
      fail($sformatf(
           "stream %0d event %0d: trunc flag %0d, expected %0d",
           stream,
           expected.id,
           frag.trunc,
           expected.trunc
           ));
    end
    if (!same_bytes(assembled[stream], expected.kept)) begin
      fail($sformatf(
           "stream %0d event %0d: %0d bytes delivered, %0d expected or data differ",
           stream,
           expected.id,
           total,
           expected.kept.size()
           ));
    end
  endfunction

  function automatic void deliver(Frag frag);
    int   stream = frag.stream;
    Event expected;
    if (expected_q[stream].size() == 0) begin
      fail($sformatf("stream %0d: fragment with no event expected", stream));
      return;
    end
    expected = expected_q[stream][0];
    if (frag.first != !assembling[stream]) begin
      fail($sformatf(
           "stream %0d event %0d: first flag %0d at byte %0d",
           stream,
           expected.id,
           frag.first,
           assembled[stream].size()
           ));
    end
    if (!assembling[stream]) begin
      assembled[stream].delete();
      assembling[stream] = 1'b1;
    end
    if (frag.dest != expected.dest) begin
      fail($sformatf(
           "stream %0d event %0d: destination %0d, expected %0d",
           stream,
           expected.id,
           frag.dest,
           expected.dest
           ));
    end
    if (frag.shift != assembled[stream].size() % 8) begin
      fail($sformatf(
           "stream %0d event %0d: shift %0d at byte %0d",
           stream,
           expected.id,
           frag.shift,
           assembled[stream].size()
           ));
    end
    if (frag.length > expected.psize || (!frag.last && frag.length != expected.psize)) begin
      fail($sformatf(
           "stream %0d event %0d: fragment of %0d bytes, payload size %0d, last %0d",
           stream,
           expected.id,
           frag.length,
           expected.psize,
           frag.last
           ));
    end
    for (int i = 0; i < frag.length; i++) begin
      assembled[stream].push_back(frag.bytes[frag.shift+i]);
    end
    if (frag.last) begin
      finish_event(stream, frag);
      assembling[stream] = 1'b0;
    end
  endfunction

  function automatic void drain_empty_frags();
    while (frag_q.size() != 0 && frag_q[0].words == 0) begin
      deliver(frag_q.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      cut_stream_q.delete();
      cut_dest_q.delete();
      frag_q.delete();
      for (int s = 0; s < STREAMS; s++) begin
        assembling[s] = 1'b0;
        assembled[s].delete();
      end
    end
    if (rst_request) begin
      s_cut_valid  <= 1'b0;
      m_data_ready <= 1'b0;
      cut_shown = 1'b0;
      if (cut_force >= 0) s_cut_stream <= 4'(cut_force);
    end else begin
      accepted = !rst && s_cut_valid && s_cut_ready;
      if (accepted) begin
        if (!m_stream_ready[s_cut_stream]) begin
          fail($sformatf("cut of stream %0d accepted while not ready", s_cut_stream));
        end
        cut_stream_q.push_back(int'(s_cut_stream));
        cut_dest_q.push_back(int'(m_stream_dest[s_cut_stream*5+:5]));
      end
      if (accepted && int'(s_cut_stream) == cut_force) begin
        cut_force = -1;
      end
      // A stream is driven for a cycle before its request, as the splicer does.
      if (cut_force >= 0 && (rst || !s_cut_valid || accepted)) begin
        s_cut_valid  <= int'(s_cut_stream) == cut_force;
        s_cut_stream <= 4'(cut_force);
        cut_shown = 1'b0;
      end else if (rst || !s_cut_valid || accepted) begin
        cut_candidates.delete();
        for (int s = 0; s < STREAMS; s++) begin
          if (m_stream_ready[s] && !cut_block[s] && !(accepted && s == int'(s_cut_stream))) begin
            cut_candidates.push_back(s);
          end
        end
        if (!hold && cut_shown && !accepted && int'(s_cut_stream) inside {cut_candidates}) begin
          s_cut_valid <= 1'b1;
          cut_shown = 1'b0;
        end else if (!hold && cut_candidates.size() != 0 &&
                     ($urandom % 100) >= cut_idle_percent) begin
          s_cut_valid  <= 1'b0;
          s_cut_stream <= 4'(cut_candidates[$urandom%cut_candidates.size()]);
          cut_shown = 1'b1;
        end else begin
          s_cut_valid <= 1'b0;
          cut_shown = 1'b0;
        end
      end

      // descriptors
      if (!rst && m_frag_valid) begin
        if (cut_stream_q.size() == 0) begin
          fail("descriptor without an accepted cut");
        end else begin
          new_frag = new;
          new_frag.stream = cut_stream_q.pop_front();
          new_frag.dest = cut_dest_q.pop_front();
          new_frag.length = int'(m_frag_length);
          new_frag.first = m_frag_first;
          new_frag.last = m_frag_last;
          new_frag.trunc = m_frag_trunc;
          new_frag.error = m_frag_error;
          new_frag.shift = int'(m_frag_shift);
          new_frag.words = (new_frag.length == 0) ? 0 :
              (new_frag.shift + new_frag.length + 31) / 32;
          new_frag.got = 0;
          frag_q.push_back(new_frag);
        end
      end

      // data
      drain_empty_frags();
      if (!rst && m_data_valid && m_data_ready) begin
        if (frag_q.size() == 0) begin
          fail("data word without a descriptor");
        end else begin
          data_frag = frag_q[0];
          for (int i = 0; i < 32; i++) begin
            data_frag.bytes.push_back(m_data[8*i+:8]);
          end
          data_frag.got++;
          if (data_frag.got == data_frag.words) begin
            if (!m_data_last) begin
              fail($sformatf(
                   "stream %0d: last word of a fragment without m_data_last", data_frag.stream));
            end
            void'(frag_q.pop_front());
            deliver(data_frag);
          end else if (m_data_last) begin
            fail($sformatf(
                 "stream %0d: m_data_last on word %0d of %0d",
                 data_frag.stream,
                 data_frag.got,
                 data_frag.words
                 ));
          end
        end
      end
      drain_empty_frags();
      m_data_ready <= ($urandom % 100) >= data_stall_percent;
    end
  end

  // STATISTICS
  always @(posedge clk) begin
    if (!rst) begin
      stat_event += m_stat_event;
      stat_trunc += m_stat_truncated;
      stat_disabled += m_stat_disabled_beat;
      stat_framing += m_stat_framing_error;
      stat_tuser += m_stat_tuser_error;
      stat_err_quota += m_err_quota_overrun;
      stat_err_staging += m_err_staging_full;
    end
  end

  // QUOTA
  // No stream holds more staging than its quota, whatever its source does.
  always @(posedge clk) begin
    if (!rst) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (8 * int'(dut.occupancy_words[s*14+:14]) > model_quota[s]) begin
          fail($sformatf(
               "stream %0d holds %0d staging bytes, quota %0d",
               s,
               8 * int'(dut.occupancy_words[s*14+:14]),
               model_quota[s]
               ));
        end
      end
    end
  end

  // LINK NEVER HELD
  always @(posedge clk) begin
    if (!rst && !s_link_tready) begin
      fail("s_link_tready low outside reset");
    end
    if (cycle > MAX_CYCLES) begin
      fail("watchdog");
      $display("TEST ingress FAIL watchdog after %0d cycles in %s", cycle, case_name);
      $finish;
    end
  end

  // CONFIGURATION
  task automatic write_row(int stream, bit enable, int dest, int quota, int link = LINK);
    @(posedge clk);
    cfg_stream_we <= 1'b1;
    cfg_stream_index <= {2'(link), 4'(stream)};
    cfg_stream_enable <= enable;
    cfg_stream_dest <= 5'(dest);
    cfg_stream_quota <= 17'(quota);
    if (link == LINK) begin
      model_enable[stream] = enable;
      model_dest[stream]   = dest;
      model_quota[stream]  = quota;
    end
    @(posedge clk);
    cfg_stream_we <= 1'b0;
  endtask

  task automatic set_payload_size(int size);
    @(posedge clk);
    cfg_payload_size <= 14'(size);
    model_psize = size < MIN_PAYLOAD ? MIN_PAYLOAD : (size > MAX_PAYLOAD ? MAX_PAYLOAD : size);
    @(posedge clk);
  endtask

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // WAITS
  function automatic bit link_idle();
    for (int s = 0; s < STREAMS; s++) begin
      if (beat_q[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit all_delivered();
    for (int s = 0; s < STREAMS; s++) begin
      if (expected_q[s].size() != 0 || assembling[s]) return 1'b0;
    end
    return frag_q.size() == 0 && cut_stream_q.size() == 0;
  endfunction

  task automatic wait_sent(int stream, int limit = 100000);
    int waited = 0;
    while (beat_q[stream].size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("stream %0d beats not sent", stream));
    settle(8);
  endtask

  task automatic wait_drain(int limit = 400000);
    int waited = 0;
    while (!(link_idle() && all_delivered()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (beat_q[s].size() != 0 || expected_q[s].size() != 0) begin
          $display("stream %0d: %0d beats unsent, %0d events undelivered, ready %0d xoff %0d", s,
                   beat_q[s].size(), expected_q[s].size(), m_stream_ready[s], m_xoff[s]);
        end
      end
      fail($sformatf("traffic did not drain in %0d cycles", limit));
    end
    settle(12);
    check_pages();
  endtask

  // Drained, every stream holds exactly the page it writes; any other page is free. The RAM
  // has one spare page per stream beyond the staging size. No stream shows staged words.
  task automatic check_pages();
    int total_pages = PAGES + STREAMS;
    int free_pages = total_pages - int'(dut.intake.first_use_reg) +
        int'(dut.intake.free_list.count);
    if (m_stream_held != '0)
      fail($sformatf("streams %h held after the traffic drained", m_stream_held));
    if (free_pages != total_pages - STREAMS) begin
      fail($sformatf(
           "%0d pages free after the traffic drained, expected %0d",
           free_pages,
           total_pages - STREAMS
           ));
    end
  endtask

  // CASES
  task automatic reset_counts();
    expect_events = 0;
    expect_trunc = 0;
    expect_framing = 0;
    expect_tuser = 0;
    expect_disabled = 0;
    expect_overrun = 0;
    seen_events = 0;
    seen_trunc = 0;
    seen_may_trunc = 0;
    seen_refused = 0;
    seen_error = 0;
    stat_event = 0;
    stat_trunc = 0;
    stat_disabled = 0;
    stat_framing = 0;
    stat_tuser = 0;
    stat_err_quota = 0;
    stat_err_staging = 0;
  endtask

  task automatic case_begin(string name);
    case_name = name;
    case_errors_before = errors;
    case_first_error = "";
    reset_counts();
  endtask

  task automatic check_counts();
    if (seen_events != expect_events) begin
      fail($sformatf(
           "%0d events delivered, %0d refused among them, %0d expected",
           seen_events,
           seen_refused,
           expect_events
           ));
    end
    if (stat_event != seen_events) begin
      fail($sformatf("event count %0d, %0d events delivered", stat_event, seen_events));
    end
    if (seen_trunc != expect_trunc + seen_may_trunc + seen_refused) begin
      fail($sformatf(
           "truncation flags %0d, expected %0d plus %0d over quota plus %0d refused",
           seen_trunc,
           expect_trunc,
           seen_may_trunc,
           seen_refused
           ));
    end
    if (stat_trunc != seen_trunc) begin
      fail($sformatf("truncation count %0d, %0d truncation flags", stat_trunc, seen_trunc));
    end
    // every truncation at an overrun raises exactly one of the two error events
    if (stat_err_quota + stat_err_staging != seen_may_trunc + expect_overrun) begin
      fail($sformatf(
           "%0d quota and %0d staging error events for %0d overrun truncations",
           stat_err_quota,
           stat_err_staging,
           seen_may_trunc + expect_overrun
           ));
    end
    if (stat_framing != expect_framing) begin
      fail($sformatf("framing error count %0d, expected %0d", stat_framing, expect_framing));
    end
    if (stat_tuser != expect_tuser || seen_error != expect_tuser) begin
      fail($sformatf(
           "TUSER error count %0d, flags %0d, expected %0d", stat_tuser, seen_error, expect_tuser));
    end
    if (stat_disabled != expect_disabled) begin
      fail($sformatf("disabled beat count %0d, expected %0d", stat_disabled, expect_disabled));
    end
  endtask

  task automatic case_end();
    check_counts();
    if (errors == case_errors_before) begin
      $display("CASE %s PASS (%0d events)", case_name, seen_events);
    end else begin
      $display("CASE %s FAIL %s", case_name, case_first_error);
    end
  endtask

  task automatic configure_all(int quota);
    for (int s = 0; s < STREAMS; s++) begin
      write_row(s, 1'b1, (s * 7 + 3) % DESTS, quota);
    end
    honor_xoff = '1;
    paused = '0;
    cut_block = '0;
  endtask

  task automatic apply_reset();
    hold = 1'b1;
    @(negedge clk);
    rst_request = 1'b1;
    settle(4);
    for (int s = 0; s < STREAMS; s++) begin
      expected_q[s].delete();
      model_enable[s] = 1'b0;
      model_dest[s]   = 0;
      model_quota[s]  = 0;
    end
    @(negedge clk);
    rst_request = 1'b0;
    settle(2);
  endtask

  // RANDOM TRAFFIC
  // Interleaved events of random size on every stream, with XOFF from consumer stalls.
  task automatic run_random(int events_per_stream, bit with_errors);
    int sent = 0;
    int remaining[STREAMS];
    for (int s = 0; s < STREAMS; s++) remaining[s] = events_per_stream;
    hold = 1'b0;
    while (sent < events_per_stream * STREAMS) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (remaining[s] != 0 && beat_q[s].size() < 64) begin
          int kind = KIND_OK;
          int length = random_length(model_psize);
          if (with_errors) begin
            int pick = $urandom % 100;
            if (pick < 5) kind = KIND_TUSER;
            else if (pick < 8) kind = KIND_FRAME_MID;
            else if (pick < 10) kind = KIND_FRAME_LAST;
            else if (pick < 14) kind = KIND_NULL_LAST;
          end
          void'(send_event(
              s, length, kind, (length + 7) / 8 > 1 ? $urandom % ((length + 7) / 8 - 1) : 0
          ));
          remaining[s]--;
          sent++;
        end
      end
      if ($urandom % 8 == 0) begin
        cut_block = 16'($urandom) & 16'($urandom);
      end
      settle(200);
    end
    cut_block = '0;
    wait_drain();
  endtask

  task automatic case_random_traffic(string name, int events_per_stream, int size);
    case_begin(name);
    configure_all(3072);
    set_payload_size(size);
    link_idle_percent  = $urandom % 30;
    cut_idle_percent   = $urandom % 60;
    data_stall_percent = $urandom % 50;
    $display("%s: payload size %0d, link idle %0d%%, cut idle %0d%%, data stall %0d%%", name,
             model_psize, link_idle_percent, cut_idle_percent, data_stall_percent);
    run_random(events_per_stream, 1'b1);
    link_idle_percent  = 10;
    cut_idle_percent   = 30;
    data_stall_percent = 20;
    case_end();
  endtask

  // XOFF REACTION
  // One stream sends every cycle into a stalled consumer and stops exactly REACTION cycles
  // after XOFF rises. Nothing may be truncated.
  task automatic case_xoff_reaction();
    int   stream = 2;
    int   quota = 2048;
    int   rise_cycle = -1;
    int   sent_at_rise = 0;
    int   sent_at_stop;
    int   after_rise;
    Event big;
    case_begin("xoff_reaction_16");
    write_row(stream, 1'b1, 5, quota);
    cut_block = '0;
    cut_block[stream] = 1'b1;
    link_idle_percent = 0;
    settle(8);
    big = send_event(stream, 4000);
    beats_sent[stream] = 0;
    while (rise_cycle < 0) begin
      @(posedge clk);
      if (m_xoff[stream]) begin
        rise_cycle = cycle;
      end
      if (beat_q[stream].size() == 0) break;
    end
    settle(3 * REACTION);
    sent_at_stop = beats_sent[stream];
    sent_at_rise = xoff_rise_beats[stream];
    after_rise   = sent_at_stop - sent_at_rise;
    if (rise_cycle < 0) begin
      fail("XOFF never rose");
    end else begin
      // the count at the rise holds the beat of the rise cycle, REACTION beats follow it
      $display("xoff_reaction: XOFF high after %0d beats, %0d beats in all, %0d after the rise",
               sent_at_rise, sent_at_stop, after_rise);
      if (after_rise != REACTION) begin
        fail($sformatf(
             "source sent %0d beats after the XOFF cycle, expected %0d", after_rise, REACTION));
      end
      if (8 * sent_at_stop > quota) begin
        fail($sformatf("%0d bytes staged against a quota of %0d", 8 * sent_at_stop, quota));
      end
      if (sent_at_rise > (quota - SKID) / 8 + 4) begin
        fail($sformatf(
             "XOFF rose after %0d words, rising point %0d words", sent_at_rise, (quota - SKID) / 8
             ));
      end
    end
    if (stat_trunc != 0) fail("truncation under XOFF honoured at the reaction time");
    cut_block[stream] = 1'b0;
    wait_drain();
    if (m_xoff[stream]) fail("XOFF still high after the stream drained");
    link_idle_percent = 10;
    case_end();
  endtask

  // SOURCE IGNORING XOFF
  task automatic case_xoff_ignored();
    int stream = 0;
    case_begin("xoff_ignored");
    configure_all(3072);
    write_row(stream, 1'b1, 1, 1024);
    honor_xoff[stream] = 1'b0;
    cut_block[stream] = 1'b1;
    link_idle_percent = 10;
    hold = 1'b0;
    for (int i = 0; i < 12; i++) begin
      Event overrun = send_event(stream, 400 + $urandom % 300);
      overrun.may_trunc = 1'b1;
      for (int s = 1; s < 6; s++) begin
        void'(send_event(s, random_length(model_psize)));
      end
    end
    wait_sent(stream);
    settle(200);
    cut_block[stream] = 1'b0;
    wait_drain();
    if (seen_may_trunc == 0) fail("no event was truncated over quota");
    // the overrun is a quota overrun, never a full staging RAM
    if (stat_err_quota == 0 || stat_err_staging != 0) begin
      fail($sformatf(
           "%0d quota and %0d staging error events for quota overruns",
           stat_err_quota,
           stat_err_staging
           ));
    end
    honor_xoff[stream] = 1'b1;
    case_end();
  endtask

  // QUOTA TO THE WORD
  // A source that ignores XOFF sends one event of 150 words into a stalled consumer with two
  // idle cycles after every beat. The quota of 1,024 bytes holds exactly 128 words, so the
  // 129th beat is the first that would take the occupancy above the quota.
  task automatic case_quota_exact();
    int   stream = 11;
    int   quota = 1024;
    Event over;
    case_begin("quota_exact");
    configure_all(3072);
    write_row(stream, 1'b1, 6, quota);
    honor_xoff[stream] = 1'b0;
    cut_block[stream] = 1'b1;
    link_gap = 2;
    hold = 1'b0;
    over = send_event(stream, 150 * 8);
    over.kept.delete();
    for (int i = 0; i < quota; i++) over.kept.push_back(over.sent[i]);
    over.trunc = 1'b1;
    expect_overrun = 1;
    wait_sent(stream);
    settle(20);
    if (8 * int'(dut.occupancy_words[stream*14+:14]) != quota) begin
      fail($sformatf(
           "%0d bytes staged at the overrun, quota %0d",
           8 * int'(dut.occupancy_words[stream*14+:14]),
           quota
           ));
    end
    cut_block[stream] = 1'b0;
    link_gap = 0;
    wait_drain();
    if (stat_err_quota != 1) fail($sformatf("%0d quota error events, expected 1", stat_err_quota));
    honor_xoff[stream] = 1'b1;
    case_end();
  endtask

  // EVENT QUEUE XOFF
  // Short events into a stalled consumer raise XOFF on the event count before the quota.
  task automatic case_event_queue_xoff();
    int stream = 13;
    bit rose = 1'b0;
    case_begin("event_queue_xoff");
    configure_all(8192);
    cut_block[stream] = 1'b1;
    link_idle_percent = 0;
    hold = 1'b0;
    for (int i = 0; i < 150; i++) void'(send_event(stream, $urandom % 9));
    for (int i = 0; i < 3000 && !rose; i++) begin
      @(posedge clk);
      rose = m_xoff[stream] && beat_q[stream].size() != 0;
    end
    if (!rose) fail("XOFF did not rise on queued events");
    settle(200);
    cut_block[stream] = 1'b0;
    wait_drain();
    link_idle_percent = 10;
    case_end();
  endtask

  // EVENT QUEUE FULL
  // A source that ignores XOFF with the queue full has events refused. Each refused event is
  // closed as truncated before any byte was staged and still gives one empty frame with the
  // FIRST, LAST and TRUNC flags, in event order, and every event is counted once.
  task automatic case_event_queue_full();
    int stream = 14;
    case_begin("event_queue_full");
    configure_all(8192);
    honor_xoff[stream] = 1'b0;
    cut_block[stream] = 1'b1;
    link_idle_percent = 0;
    hold = 1'b0;
    for (int i = 0; i < 100; i++) begin
      Event tiny = send_event(stream, $urandom % 17);
      tiny.may_refuse = 1'b1;
    end
    wait_sent(stream);
    settle(50);
    cut_block[stream] = 1'b0;
    // events that start while refused events wait are refused too
    for (int i = 0; i < 5; i++) begin
      Event late = send_event(stream, 1 + $urandom % 30);
      late.may_refuse = 1'b1;
    end
    wait_drain();
    if (seen_refused == 0) fail("no event was refused with the queue full");
    $display("event_queue_full: %0d of %0d events refused", seen_refused, seen_events);
    honor_xoff[stream] = 1'b1;
    link_idle_percent  = 10;
    case_end();
  endtask

  // REFUSED EVENTS ACROSS A REMAP
  // Events are refused on a full queue, the stream is remapped while they still wait, and
  // the events refused after the remap wait behind them. Every refused event gives its empty
  // frame to the destination bound at its own start.
  task automatic case_refused_remap();
    int stream = 12;
    int old_dest = 4;
    int new_dest = 17;
    int refused_before;
    case_begin("refused_remap");
    configure_all(8192);
    write_row(stream, 1'b1, old_dest, 8192);
    honor_xoff[stream] = 1'b0;
    cut_block[stream] = 1'b1;
    link_idle_percent = 0;
    hold = 1'b0;
    for (int i = 0; i < 90; i++) begin
      Event tiny = send_event(stream, $urandom % 9);
      tiny.may_refuse = 1'b1;
    end
    wait_sent(stream);
    settle(20);
    if (!dut.refused_waiting[stream]) fail("no refused event waiting at the remap");
    refused_before = stat_trunc;
    write_row(stream, 1'b1, new_dest, 8192);
    settle(4);
    for (int i = 0; i < 20; i++) begin
      Event late = send_event(stream, $urandom % 9);
      late.may_refuse = 1'b1;
    end
    wait_sent(stream);
    settle(20);
    if (stat_trunc - refused_before != 20) begin
      fail($sformatf("%0d of 20 events refused after the remap", stat_trunc - refused_before));
    end
    cut_block[stream] = 1'b0;
    wait_drain();
    $display("refused_remap: %0d of %0d events refused", seen_refused, seen_events);
    honor_xoff[stream] = 1'b1;
    link_idle_percent  = 10;
    case_end();
  endtask

  // REFUSED EVENTS BESIDE CLOSES
  // Refused events wait on a stalled stream while eight other streams close one-beat events
  // at line rate. When the stall ends, every cycle in which the stream has room and refused
  // events wait must put one of them in the queue, also when another event closes in it.
  int unsigned beside_admitted;
  int unsigned beside_missed;
  int beside_stream = -1;
  bit beside_due;
  int beside_closed;

  always @(posedge clk) begin
    if (!rst && beside_stream >= 0) begin
      if (beside_due && int'(dut.closed_count[beside_stream*7+:7]) != beside_closed + 1) begin
        beside_missed++;
      end else if (beside_due) begin
        beside_admitted++;
      end
      beside_due = dut.close_valid && int'(dut.close_stream) != beside_stream &&
          dut.refused_waiting[beside_stream] && dut.queue_room[beside_stream] &&
          !(dut.pop_valid && int'(dut.pop_stream) == beside_stream);
      beside_closed = int'(dut.closed_count[beside_stream*7+:7]);
    end else begin
      beside_due = 1'b0;
    end
  end

  task automatic case_refused_beside_closes();
    int stream = 14;
    case_begin("refused_beside_closes");
    configure_all(8192);
    honor_xoff[stream] = 1'b0;
    cut_block[stream] = 1'b1;
    link_idle_percent = 0;
    hold = 1'b0;
    for (int i = 0; i < 80; i++) begin
      Event tiny = send_event(stream, $urandom % 9);
      tiny.may_refuse = 1'b1;
    end
    wait_sent(stream);
    settle(20);
    if (!dut.refused_waiting[stream]) fail("no refused event waiting before the burst");
    beside_admitted = 0;
    beside_missed = 0;
    beside_stream = stream;
    for (int s = 0; s < 8; s++) begin
      for (int i = 0; i < 150; i++) void'(send_event(s, 1 + $urandom % 8));
    end
    settle(40);
    cut_block[stream] = 1'b0;
    wait_drain();
    beside_stream = -1;
    $display("refused_beside_closes: %0d refused events entered beside a close, %0d waited",
             beside_admitted, beside_missed);
    if (beside_admitted == 0) fail("no refused event entered the queue beside a close");
    if (beside_missed != 0) begin
      fail($sformatf("%0d cycles with room left refused events waiting beside a close",
                     beside_missed));
    end
    honor_xoff[stream] = 1'b1;
    link_idle_percent  = 10;
    case_end();
  endtask

  // STALLED STREAM OF TINY EVENTS
  // A stalled stream sends 1-byte and zero-length events back to back beside four streams
  // within their quotas. Each 1-byte event is charged a whole word and each zero-length event
  // a place among the closed events, so XOFF rises on the event count long before the
  // occupancy nears the quota, and no event is refused or truncated. The other streams lose
  // nothing and never see XOFF.
  task automatic case_stalled_tiny_events();
    int stalled = 9;
    int quota = 1024;
    int peak_events = 0;
    int peak_words = 0;
    int words_at_rise = -1;
    int events_at_rise = -1;
    int waited = 0;
    bit other_xoff = 1'b0;
    bit others_done = 1'b0;
    case_begin("stalled_tiny_events");
    for (int s = 0; s < STREAMS; s++) begin
      write_row(s, s == stalled || s < 4, (s * 5 + 1) % DESTS, s == stalled ? quota : 8192);
    end
    honor_xoff = '1;
    paused = '0;
    cut_block = '0;
    cut_block[stalled] = 1'b1;
    link_idle_percent = 0;
    settle(8);
    hold = 1'b0;
    for (int i = 0; i < 300; i++) void'(send_event(stalled, i % 2));
    for (int s = 0; s < 4; s++) begin
      for (int i = 0; i < 25; i++) void'(send_event(s, random_length(model_psize)));
    end
    while (!others_done && waited < 200000) begin
      @(posedge clk);
      waited++;
      peak_events = int'(dut.closed_count[stalled*7+:7]) > peak_events ?
          int'(dut.closed_count[stalled*7+:7]) : peak_events;
      peak_words = int'(dut.occupancy_words[stalled*14+:14]) > peak_words ?
          int'(dut.occupancy_words[stalled*14+:14]) : peak_words;
      if (m_xoff[stalled] && words_at_rise < 0) begin
        words_at_rise  = int'(dut.occupancy_words[stalled*14+:14]);
        events_at_rise = int'(dut.closed_count[stalled*7+:7]);
      end
      if (|m_xoff[3:0]) other_xoff = 1'b1;
      others_done = 1'b1;
      for (int s = 0; s < 4; s++) begin
        if (beat_q[s].size() != 0 || expected_q[s].size() != 0) others_done = 1'b0;
      end
    end
    $display("stalled_tiny_events: XOFF at %0d events and %0d words, at most %0d events and \
%0d words held", events_at_rise, words_at_rise, peak_events, peak_words);
    if (!others_done) fail("streams within quota not delivered beside the stalled stream");
    if (other_xoff) fail("a stream within its quota saw XOFF");
    if (words_at_rise < 0) fail("XOFF of the stalled stream never rose");
    else if (events_at_rise < 40 || 8 * words_at_rise >= quota - SKID) begin
      fail($sformatf(
           "XOFF rose at %0d events and %0d words, not on the event count",
           events_at_rise,
           words_at_rise
           ));
    end
    if (peak_events > 65) fail($sformatf("%0d closed events held, limit 65", peak_events));
    if (stat_trunc != 0) fail($sformatf("%0d events truncated", stat_trunc));
    cut_block[stalled] = 1'b0;
    wait_drain();
    link_idle_percent = 10;
    case_end();
  endtask

  // STAGING RULE WITH DISABLED STREAMS
  // One enabled stream takes the whole staging rule (quota plus 512 bytes equals the staging
  // size) while the other fifteen are disabled. Its source honours XOFF into a stalled
  // consumer, so nothing may be truncated.
  task automatic case_staging_rule_disabled_streams();
    int stream = 3;
    int quota = PAGES * 256 - 512;
    case_begin("staging_rule_disabled_streams");
    for (int s = 0; s < STREAMS; s++) write_row(s, s == stream, 7, s == stream ? quota : 3584);
    honor_xoff = '1;
    paused = '0;
    cut_block = '0;
    cut_block[stream] = 1'b1;
    link_idle_percent = 0;
    hold = 1'b0;
    for (int i = 0; i < 20; i++) void'(send_event(stream, 4000 + $urandom % 64));
    for (int i = 0; i < 30000 && !m_xoff[stream]; i++) @(posedge clk);
    settle(400);
    if (!m_xoff[stream]) fail("XOFF did not rise below the quota");
    if (stat_trunc != 0) fail("events truncated within the staging rule");
    if (m_stream_held != 16'(1 << stream)) begin
      fail($sformatf("held streams %h with only stream %0d staged", m_stream_held, stream));
    end
    cut_block[stream] = 1'b0;
    wait_drain();
    link_idle_percent = 10;
    case_end();
  endtask

  // STAGING FULL
  // Quotas above the staging size with every consumer stalled: pages run out, events are
  // truncated and counted, and everything kept is delivered after the stall.
  task automatic case_staging_full();
    case_begin("staging_full");
    configure_all(8192);
    cut_block = '1;
    hold = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      for (int i = 0; i < 3; i++) begin
        Event staged = send_event(s, 1500 + $urandom % 1500);
        staged.may_trunc = 1'b1;
      end
    end
    for (int s = 0; s < STREAMS; s++) wait_sent(s);
    settle(100);
    cut_block = '0;
    wait_drain();
    if (seen_may_trunc == 0) fail("no event was truncated with the staging full");
    if (stat_err_staging == 0) fail("no staging-full error event with the staging full");
    case_end();
  endtask

  // TUSER AND FRAMING ERRORS
  task automatic case_errors();
    int stream = 9;
    case_begin("tuser_and_framing_errors");
    configure_all(4096);
    void'(send_event(stream, 700, KIND_TUSER));
    void'(send_event(stream, 3, KIND_TUSER));
    void'(send_event(stream, 0, KIND_TUSER));
    void'(send_event(stream, 100, KIND_FRAME_MID, 0));
    void'(send_event(stream, 50));
    void'(send_event(stream, 200, KIND_FRAME_MID, 3));
    void'(send_event(stream, 10));
    void'(send_event(stream, 45, KIND_FRAME_LAST));
    void'(send_event(stream, 0));
    void'(send_event(stream, 5, KIND_FRAME_LAST));
    void'(send_event(stream, 300, KIND_FRAME_MID, 30));
    void'(send_event(stream, 64));
    void'(send_event(stream, 512, KIND_NULL_LAST));
    void'(send_event(stream, 8, KIND_NULL_LAST));
    void'(send_event(10, 900, KIND_FRAME_MID, 100));
    void'(send_event(10, 900, KIND_TUSER));
    hold = 1'b0;
    wait_drain();
    case_end();
  endtask

  // DISABLED STREAM
  task automatic case_disabled_stream();
    int   stream = 7;
    Event cut_short;
    case_begin("disabled_stream");
    configure_all(4096);
    honor_xoff[stream] = 1'b0;
    write_row(stream, 1'b0, 2, 4096);
    // a row for the same stream of another link must not enable this one
    write_row(stream, 1'b1, 2, 4096, (LINK + 1) % 4);
    settle(4);
    hold = 1'b0;
    void'(send_event(stream, 300, KIND_OK, 0, -1, 1'b0));
    void'(send_event(stream, 0, KIND_OK, 0, -1, 1'b0));
    wait_sent(stream);
    write_row(stream, 1'b1, 2, 4096);
    settle(4);
    void'(send_event(stream, 250));
    // disable with an event open: the 10 beats sent are kept and the event is truncated
    cut_short = send_event(stream, 400, KIND_OK, 0, 10);
    cut_short.kept.delete();
    for (int i = 0; i < 80; i++) cut_short.kept.push_back(cut_short.sent[i]);
    cut_short.trunc = 1'b1;
    wait_sent(stream);
    // every link beat closes an event while the disabled stream's close waits
    link_idle_percent = 0;
    for (int s = 0; s < 4; s++) begin
      for (int i = 0; i < 30; i++) void'(send_event(s, $urandom % 9));
    end
    settle(10);
    write_row(stream, 1'b0, 2, 4096);
    settle(20);
    release_held(stream);
    link_idle_percent = 10;
    wait_sent(stream);
    write_row(stream, 1'b1, 2, 4096);
    settle(4);
    void'(send_event(stream, 333));
    wait_drain();
    honor_xoff[stream] = 1'b1;
    case_end();
  endtask

  // REMAP IN MID-EVENT
  // Events closed or open at the remap keep the old destination, the next one takes the new.
  task automatic case_remap_mid_event();
    int stream = 4;
    int old_dest = 3;
    int new_dest = 9;
    case_begin("remap_mid_event");
    for (int s = 0; s < STREAMS; s++) write_row(s, s == stream, s == stream ? old_dest : 20, 4096);
    cut_block = '0;
    cut_block[stream] = 1'b1;
    hold = 1'b0;
    void'(send_event(stream, 300));
    void'(send_event(stream, 0));
    void'(send_event(stream, 500, KIND_OK, 0, 3));
    wait_sent(stream);
    write_row(stream, 1'b1, new_dest, 4096);
    settle(6);
    release_held(stream);
    void'(send_event(stream, 700));
    wait_sent(stream);
    settle(10);
    if (!m_stream_ready[stream] || m_stream_dest[stream*5+:5] != 5'(old_dest)) begin
      fail("queued head event does not show the old destination");
    end
    if (!m_dest_ready[old_dest] || m_dest_ready[new_dest]) begin
      fail("destination ready vector does not follow the head event");
    end
    cut_block[stream] = 1'b0;
    wait_drain();
    case_end();
  endtask

  // PAYLOAD SIZE CHANGE UNDER TRAFFIC
  task automatic case_payload_size_change();
    int stream = 5;
    case_begin("payload_size_change");
    configure_all(4096);
    set_payload_size(200);
    hold = 1'b0;
    // open event under 200 bytes, size raised while it holds bytes
    void'(send_event(stream, 1000, KIND_OK, 0, 40));
    wait_sent(stream);
    set_payload_size(1400);
    settle(4);
    release_held(stream);
    void'(send_event(stream, 3000));
    wait_sent(stream);
    // open event under 1400 bytes, size lowered while it holds bytes
    void'(send_event(stream, 2900, KIND_OK, 0, 200));
    wait_sent(stream);
    set_payload_size(100);
    settle(4);
    release_held(stream);
    void'(send_event(stream, 450));
    for (int s = 0; s < STREAMS; s++) begin
      if (s != stream) void'(send_event(s, random_length(200)));
    end
    wait_drain();
    set_payload_size(256);
    case_end();
  endtask

  // XOFF IN MID-EVENT
  task automatic case_xoff_mid_event();
    int   stream = 6;
    int   other = 8;
    int   other_before;
    bit   paused_mid_event = 1'b0;
    Event long_event;
    case_begin("xoff_mid_event");
    configure_all(4096);
    write_row(stream, 1'b1, 4, 1024);
    set_payload_size(256);
    cut_block[stream] = 1'b1;
    hold = 1'b0;
    long_event = send_event(stream, 3000);
    for (int i = 0; i < 40; i++) void'(send_event(other, random_length(256)));
    for (int i = 0; i < 2000 && !paused_mid_event; i++) begin
      @(posedge clk);
      if (m_xoff[stream] && beat_q[stream].size() != 0) paused_mid_event = 1'b1;
    end
    if (!paused_mid_event) fail("XOFF did not rise in the middle of the event");
    other_before = beats_sent[other];
    settle(400);
    if (beats_sent[other] == other_before) fail("other stream stalled under XOFF");
    if (cycle - last_beat_cycle[stream] < 300) fail("source did not stop under XOFF");
    cut_block[stream] = 1'b0;
    wait_drain();
    case_end();
  endtask

  // BACK-TO-BACK FRAMES
  // Staged events are cut with no consumer stall; the data port must not idle.
  task automatic case_throughput();
    int first_word = -1;
    int last_word = 0;
    int words = 0;
    int idle = 0;
    int frag_cycle = -1;
    int first_latency = -1;
    case_begin("back_to_back");
    configure_all(2048);
    for (int s = 10; s < 13; s++) write_row(s, 1'b1, s, 16384);
    set_payload_size(1400);
    cut_block = '1;
    hold = 1'b0;
    for (int i = 0; i < 3; i++) begin
      void'(send_event(10, 2800));
      void'(send_event(11, 2900));
      void'(send_event(12, 4200));
    end
    wait_sent(10);
    wait_sent(11);
    wait_sent(12);
    settle(20);
    cut_idle_percent   = 0;
    data_stall_percent = 0;
    settle(2);
    cut_block = '0;
    while (!all_delivered() && words < 10000) begin
      @(posedge clk);
      if (m_frag_valid && frag_cycle < 0) frag_cycle = cycle;
      if (m_data_valid) begin
        if (first_word < 0) begin
          first_word = cycle;
          first_latency = cycle - frag_cycle;
        end
        last_word = cycle;
        words++;
      end else if (first_word >= 0 && !all_delivered()) begin
        idle++;
      end
    end
    $display("back_to_back: %0d words in %0d cycles, %0d idle, first data %0d cycles after \
its descriptor",
             words, last_word - first_word + 1, idle, first_latency);
    if (words != last_word - first_word + 1) begin
      fail($sformatf("%0d data words took %0d cycles", words, last_word - first_word + 1));
    end
    wait_drain();
    cut_idle_percent   = 30;
    data_stall_percent = 20;
    set_payload_size(256);
    case_end();
  endtask

  // RESET IN MID-TRAFFIC
  // Reset with events open and fragments in flight; in the first cycle after it a row write,
  // a beat and a cut request arrive together.
  task automatic case_reset_mid_traffic();
    Event first_event;
    case_begin("reset_mid_traffic");
    configure_all(3072);
    hold = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      for (int i = 0; i < 6; i++) void'(send_event(s, random_length(model_psize)));
    end
    settle(1500 + $urandom % 500);
    hold = 1'b1;
    @(negedge clk);
    rst_request = 1'b1;
    settle(5);
    for (int s = 0; s < STREAMS; s++) begin
      expected_q[s].delete();
      model_enable[s] = 1'b0;
      model_dest[s]   = 0;
      model_quota[s]  = 0;
    end
    reset_counts();
    // the stream of the first request is driven during reset
    cut_force = 3;
    settle(2);
    // first cycle after reset: row write, beat and cut request together
    @(negedge clk);
    rst_request = 1'b0;
    first_event = build_event(3, 8, KIND_OK, 0, 0, 1'b1);
    inject_beat = held_q[3].pop_front();
    model_enable[3] = 1'b1;
    model_dest[3] = 12;
    model_quota[3] = 3072;
    @(posedge clk);
    cfg_stream_we <= 1'b1;
    cfg_stream_index <= {2'(LINK), 4'd3};
    cfg_stream_enable <= 1'b1;
    cfg_stream_dest <= 5'd12;
    cfg_stream_quota <= 17'd3072;
    @(posedge clk);
    if (!s_link_tvalid || rst) fail("no beat in the first cycle after reset");
    if (!s_link_tready) fail("beat refused in the first cycle after reset");
    if (!s_cut_valid) fail("no cut request in the first cycle after reset");
    cfg_stream_we <= 1'b0;
    begin
      int waited = 0;
      while (cut_force >= 0 && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 100) fail("cut held from the first cycle after reset never accepted");
    end
    wait_drain();
    configure_all(3072);
    hold = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      for (int i = 0; i < 4; i++) void'(send_event(s, random_length(model_psize)));
    end
    wait_drain();
    case_end();
  endtask

  // SEQUENCE
  int payload_choices[6] = '{64, 100, 333, 1000, 1400, 1500};

  initial begin
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int s = 0; s < STREAMS; s++) begin
      beats_sent[s] = 0;
      last_beat_cycle[s] = 0;
    end
    for (int k = 0; k < HISTORY; k++) xoff_seen[k] = '1;
    apply_reset();
    set_payload_size(256);

    case_random_traffic("random_traffic_a", 60, 256);
    case_xoff_reaction();
    case_xoff_ignored();
    case_quota_exact();
    case_event_queue_xoff();
    case_event_queue_full();
    case_refused_remap();
    case_refused_beside_closes();
    case_stalled_tiny_events();
    case_staging_rule_disabled_streams();
    case_staging_full();
    case_errors();
    case_disabled_stream();
    case_remap_mid_event();
    case_payload_size_change();
    case_xoff_mid_event();
    case_throughput();
    case_random_traffic("random_traffic_b", 60, payload_choices[$urandom%6]);
    case_random_traffic("random_traffic_c", 60, 64 + $urandom % 1400);
    case_reset_mid_traffic();

    if (errors == 0) begin
      $display("TEST ingress PASS");
    end else begin
      $display("TEST ingress FAIL %s (%0d errors)", first_error, errors);
    end
    $finish;
  end

endmodule
