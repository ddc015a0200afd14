// Window, handshake, output-space, release, state and statistics assertions for bru_window.
module bru_window_chk #(
    parameter int NUM_DESTS = 32,
    parameter int NUM_PORTS = 4,
    parameter int SLOTS = 16384,
    parameter int COUNT_W = 13
) (
    input logic                         clk,
    input logic                         rst,
    // destination state
    input logic [     NUM_DESTS*32-1:0] dest_base,
    input logic [     NUM_DESTS*32-1:0] dest_next,
    input logic [NUM_DESTS*COUNT_W-1:0] dest_count,
    input logic [NUM_DESTS*COUNT_W-1:0] dest_limit,
    input logic [        NUM_DESTS-1:0] dest_enable,
    input logic [        NUM_DESTS-1:0] session_start,
    input logic [        NUM_DESTS-1:0] s_dest_empty,
    input logic [      NUM_DESTS*3-1:0] m_dest_state,
    input logic [     NUM_DESTS*32-1:0] m_dest_base,
    input logic [     NUM_DESTS*32-1:0] m_dest_next,
    // reservation
    input logic                         reserve_ok,
    input logic [                  4:0] s_reserve_dest,
    input logic                         s_reserve_ready,
    // inputs with handshakes
    input logic                         s_record_valid,
    input logic                         s_record_ready,
    input logic [                  4:0] s_record_dest,
    input logic [                 31:0] s_record_seq,
    input logic [                 13:0] s_record_slot,
    input logic [                 13:0] s_record_length,
    input logic [        NUM_PORTS-1:0] s_ack_valid,
    input logic [        NUM_PORTS-1:0] s_ack_ready,
    input logic [      NUM_PORTS*5-1:0] s_ack_dest,
    input logic [     NUM_PORTS*32-1:0] s_ack_cum,
    input logic [     NUM_PORTS*32-1:0] s_ack_trigger,
    input logic [     NUM_PORTS*64-1:0] s_ack_bitmap,
    input logic                         s_expire_valid,
    input logic                         s_expire_ready,
    input logic [                 13:0] s_expire_slot,
    input logic [                 13:0] s_expire_pos,
    input logic                         s_nocopy_valid,
    input logic                         s_nocopy_ready,
    input logic [                 13:0] s_nocopy_pos,
    input logic [                 13:0] s_nocopy_slot,
    input logic                         s_nocopy_write,
    input logic                         nocopy_take,
    input logic [                 13:0] nocopy_take_slot,
    input logic                         nocopy_take_write,
    input logic                         m_nocopy_taken_valid,
    input logic [                 13:0] m_nocopy_taken_slot,
    input logic                         m_nocopy_taken_write,
    input logic                         s_replay_valid,
    input logic                         s_replay_ready,
    input logic [                  4:0] s_replay_dest,
    input logic                         s_halt_valid,
    input logic                         s_halt_ready,
    input logic [                  4:0] s_halt_dest,
    input logic [                  7:0] s_halt_epoch,
    input logic [      NUM_DESTS*8-1:0] dest_epoch,
    input logic [        NUM_DESTS-1:0] dest_halted,
    input logic [        NUM_DESTS-1:0] dest_nocopy,
    input logic                         update_valid,
    input logic [                  4:0] update_dest,
    input logic                         update_halt,
    input logic                         replay_accept_valid,
    input logic                         replay_accept_mark,
    input logic [                  4:0] replay_accept_dest,
    input logic                         mark_word_issue,
    input logic [                  4:0] mark_word_dest,
    input logic                         s_replay_restart,
    // read output
    input logic                         m_read_valid,
    input logic                         m_read_ready,
    input logic [                 13:0] m_read_slot,
    input logic [                 31:0] m_read_seq,
    input logic [                 13:0] m_read_pos,
    // records dropped at intake
    input logic                         record_drop_take,
    input logic [                 13:0] record_drop_slot,
    // releases
    input logic [                  3:0] m_release_valid,
    input logic [             4*14-1:0] m_release_slot,
    input logic [              4*5-1:0] m_release_dest,
    // statistics
    input logic                         m_stat_ack,
    input logic                         m_stat_ack_ignored,
    input logic                         m_stat_expire_dropped,
    input logic                         m_stat_expiry,
    // pipeline internals
    input logic                         issue,
    input logic                         issue_pop,
    input logic                         issue_ack_last,
    input logic                         issue_cont,
    input logic                         read_room,
    input logic                         cont_room,
    input logic                         read_push,
    input logic                         read_fifo_ready,
    input logic                         cont_push,
    input logic                         cont_fifo_ready,
    input logic                         modify_valid,
    input logic [                  3:0] modify_release,
    input logic [             4*34-1:0] modify_entry_word,
    input logic                         modify_pop_hit,
    input logic                         modify_pop_held,
    // forwarding
    input logic [                 11:0] modify_word,
    input logic [                  7:0] modify_group,
    input logic [                 63:0] modify_due,
    input logic [             4*34-1:0] modify_entry_new,
    input logic [                 63:0] modify_due_new,
    input logic                         write_valid,
    input logic [                  7:0] write_group,
    input logic [                 63:0] write_due,
    input logic [                255:0] summary
);

  localparam int unsigned HALF_SEQ = 32'h8000_0000;
  localparam int unsigned REGION_MAX = 4096;
  localparam logic [1:0] ENTRY_FREE = 2'd0;
  localparam logic [2:0] DEST_DISABLED = 3'd0;
  localparam logic [2:0] DEST_ACTIVE = 3'd1;
  localparam logic [2:0] DEST_STANDBY = 3'd3;
  localparam logic [2:0] DEST_DRAINING = 3'd5;
  localparam int DROP_RELEASE_BOUND = 4200;  // cycles, a full-window walk

  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  // WINDOW INVARIANTS
  for (genvar d = 0; d < NUM_DESTS; d++) begin : dest
    logic [31:0] base;
    logic [31:0] next;
    logic [31:0] span;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] limit;
    assign base  = dest_base[d*32+:32];
    assign next  = dest_next[d*32+:32];
    assign span  = next - base;
    assign count = dest_count[d*COUNT_W+:COUNT_W];
    assign limit = dest_limit[d*COUNT_W+:COUNT_W];

    window_half_space :
    assert property (@(posedge clk) disable iff (rst) span < HALF_SEQ)
    else
      $error(
          "bru_window_chk: destination %0d window %0d not below half the sequence space", d, span
      );

    base_not_past_next :
    assert property (@(posedge clk) disable iff (rst) span <= REGION_MAX)
    else $error("bru_window_chk: destination %0d base %h passed next %h", d, base, next);

    count_matches_window :
    assert property (@(posedge clk) disable iff (rst) span == 32'(count))
    else $error("bru_window_chk: destination %0d count %0d, window %0d", d, count, span);

    logic [2:0] state;
    assign state = m_dest_state[d*3+:3];

    reserve_in_session :
    assert property (@(posedge clk) disable iff (rst)
        reserve_ok && (s_reserve_dest == 5'(d)) |-> state == DEST_ACTIVE || state == DEST_STANDBY)
    else $error("bru_window_chk: destination %0d reserved in state %0d", d, state);

    disabled_window_empty :
    assert property (@(posedge clk) disable iff (rst)
        state == DEST_DISABLED |-> m_dest_base[d*32+:32] == m_dest_next[d*32+:32])
    else $error("bru_window_chk: DISABLED destination %0d has a window", d);

    // A session ends only once the allocator has freed every slot of the destination.
    disabled_only_when_empty :
    assert property (@(posedge clk) disable iff (rst)
        $past(state) == DEST_DRAINING && state == DEST_DISABLED |-> $past(s_dest_empty[d]))
    else $error("bru_window_chk: destination %0d DISABLED while it holds a slot", d);

    reserve_below_limit :
    assert property (@(posedge clk) disable iff (rst)
        reserve_ok && (s_reserve_dest == 5'(d)) |-> count < limit)
    else $error("bru_window_chk: destination %0d reserved at %0d of limit %0d", d, count, limit);

    window_above_limit_shrinks :
    assert property (@(posedge clk) disable iff (rst)
        count > limit && !session_start[d] |=> count <= $past(
        count
    ))
    else $error("bru_window_chk: destination %0d window grew above its limit", d);
  end

  // HANDSHAKES
  reset_not_ready :
  assert property (@(posedge clk) rst |-> !s_reserve_ready && !s_record_ready && s_ack_ready == '0 &&
      !s_expire_ready && !s_nocopy_ready && !s_replay_ready && !s_halt_ready)
  else $error("bru_window_chk: input ready while in reset");

  // A halt of the current epoch on an enabled destination halts it in the next cycle.
  halt_applies :
  assert property (@(posedge clk) disable iff (rst)
    s_halt_valid && s_halt_ready && dest_enable[s_halt_dest] &&
      s_halt_epoch == dest_epoch[s_halt_dest*8+:8] |=> dest_halted[$past(
      s_halt_dest
  )])
  else $error("bru_window_chk: halt of the current epoch not applied");

  // MARKS AND SESSIONS
  // A replay loads a mark only in a session, and no mark word with entries to mark issues for
  // a destination that is DRAINING or DISABLED.
  replay_mark_in_session :
  assert property (@(posedge clk) disable iff (rst)
      replay_accept_valid && replay_accept_mark |-> dest_enable[replay_accept_dest])
  else $error("bru_window_chk: mark loaded for destination %0d without a session",
              replay_accept_dest);

  mark_word_in_session :
  assert property (@(posedge clk) disable iff (rst) mark_word_issue |->
      m_dest_state[mark_word_dest*3+:3] != DEST_DRAINING &&
      m_dest_state[mark_word_dest*3+:3] != DEST_DISABLED)
  else $error("bru_window_chk: mark word for destination %0d after its session ended",
              mark_word_dest);

  // NOCOPY CAUSE
  // Only the frame state sets a no-copy bit, never a halt from the loss monitor, and a restart
  // take clears it.
  for (genvar d = 0; d < NUM_DESTS; d++) begin : nocopy_cause
    nocopy_only_halted :
    assert property (@(posedge clk) disable iff (rst) dest_nocopy[d] |-> dest_halted[d])
    else $error("bru_window_chk: destination %0d has a no-copy bit without a halt", d);

    nocopy_from_frame_state :
    assert property (@(posedge clk) disable iff (rst) !dest_nocopy[d] ##1 dest_nocopy[d] |-> $past(
        update_valid && update_halt && update_dest == 5'(d)
    ))
    else $error("bru_window_chk: destination %0d no-copy bit set without a frame-state halt", d);

    nocopy_cleared_by_restart :
    assert property (@(posedge clk) disable iff (rst)
        replay_accept_valid && s_replay_restart && replay_accept_dest == 5'(d) |=> !dest_nocopy[d])
    else $error("bru_window_chk: destination %0d no-copy bit kept over a restart take", d);
  end

  reset_no_read :
  assert property (@(posedge clk) clocked && $past(rst) |-> !m_read_valid && m_release_valid == '0 &&
      !m_nocopy_taken_valid)
  else $error("bru_window_chk: output valid right after reset");

  read_hold :
  assert property (@(posedge clk) disable iff (rst) m_read_valid && !m_read_ready |=>
      m_read_valid && $stable(
      m_read_slot
  ) && $stable(
      m_read_seq
  ) && $stable(
      m_read_pos
  ))
  else $error("bru_window_chk: read descriptor changed before m_read_ready");

  record_hold :
  assert property (@(posedge clk) disable iff (rst) s_record_valid && !s_record_ready |=>
      s_record_valid && $stable(
      s_record_dest
  ) && $stable(
      s_record_seq
  ) && $stable(
      s_record_slot
  ) && $stable(
      s_record_length
  ))
  else $error("bru_window_chk: record input changed before s_record_ready");

  expire_hold :
  assert property (@(posedge clk) disable iff (rst) s_expire_valid && !s_expire_ready |=>
      s_expire_valid && $stable(
      s_expire_slot
  ) && $stable(
      s_expire_pos
  ))
  else $error("bru_window_chk: expiry input changed before s_expire_ready");

  nocopy_hold :
  assert property (@(posedge clk) disable iff (rst) s_nocopy_valid && !s_nocopy_ready |=>
      s_nocopy_valid && $stable(
      {s_nocopy_pos, s_nocopy_slot, s_nocopy_write}
  ))
  else $error("bru_window_chk: no-copy input changed before s_nocopy_ready");

  replay_hold :
  assert property (@(posedge clk) disable iff (rst) s_replay_valid && !s_replay_ready |=>
      s_replay_valid && $stable(
      s_replay_dest
  ))
  else $error("bru_window_chk: replay input changed before s_replay_ready");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : ack_port
    ack_hold :
    assert property (@(posedge clk) disable iff (rst) s_ack_valid[p] && !s_ack_ready[p] |=>
        s_ack_valid[p] && $stable(
        s_ack_dest[p*5+:5]
    ) && $stable(
        s_ack_cum[p*32+:32]
    ) && $stable(
        s_ack_trigger[p*32+:32]
    ) && $stable(
        s_ack_bitmap[p*64+:64]
    ))
    else $error("bru_window_chk: ack input %0d changed before s_ack_ready", p);

    ack_ready_only_with_valid :
    assert property (@(posedge clk) disable iff (rst) s_ack_ready[p] |-> s_ack_valid[p])
    else $error("bru_window_chk: ack ready %0d without valid", p);
  end

  // OUTPUT SPACE
  pop_needs_read_space :
  assert property (@(posedge clk) disable iff (rst) issue && issue_pop |-> read_room)
  else $error("bru_window_chk: pop issued without read descriptor space");

  ack_needs_continuation_space :
  assert property (@(posedge clk) disable iff (rst) issue && issue_ack_last && !issue_cont |-> cont_room)
  else $error("bru_window_chk: last ack operation issued without continuation space");

  read_push_has_space :
  assert property (@(posedge clk) disable iff (rst) read_push |-> read_fifo_ready)
  else $error("bru_window_chk: read descriptor pushed into a full FIFO");

  cont_push_has_space :
  assert property (@(posedge clk) disable iff (rst) cont_push |-> cont_fifo_ready)
  else $error("bru_window_chk: continuation pushed into a full FIFO");

  // STATISTICS
  // One destination name serves the ack and dropped-expiry pulses, so they never coincide.
  stat_one_event :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {m_stat_ack, m_stat_ack_ignored, m_stat_expire_dropped}
  ))
  else $error("bru_window_chk: two events share m_stat_dest");

  stat_expiry_or_dropped :
  assert property (@(posedge clk) disable iff (rst) !(m_stat_expiry && m_stat_expire_dropped))
  else $error("bru_window_chk: expiry counted and dropped in one cycle");

  // POP HOLDS
  pop_not_held :
  assert property (@(posedge clk) disable iff (rst) modify_valid && modify_pop_hit |-> !modify_pop_held)
  else $error("bru_window_chk: pop of a held destination");

  // RELEASES
  // A release comes only from an entry that owned its slot when it was modified (in flight,
  // without a copy or selectively acknowledged), never for a DISABLED destination, and only for
  // a slot recorded and not yet released.
  for (genvar lane = 0; lane < 4; lane++) begin : release_lane
    logic [1:0] state;
    logic [4:0] owner;
    assign state = modify_entry_word[lane*34+:2];
    assign owner = m_release_dest[lane*5+:5];

    release_from_held_entry :
    assert property (@(posedge clk) disable iff (rst) modify_valid && modify_release[lane] |->
        state != ENTRY_FREE)
    else $error("bru_window_chk: lane %0d releases a free entry", lane);

    release_in_session :
    assert property (@(posedge clk) disable iff (rst) m_release_valid[lane] |->
        m_dest_state[owner*3+:3] != DEST_DISABLED)
    else $error("bru_window_chk: lane %0d releases for DISABLED destination %0d", lane, owner);
  end

  logic outstanding[SLOTS];
  logic [4:0] outstanding_dest[SLOTS];
  logic release_error;
  logic [13:0] release_error_slot;

  always_ff @(posedge clk) begin
    release_error <= 1'b0;
    if (rst) begin
      for (int s = 0; s < SLOTS; s++) outstanding[s] <= 1'b0;
    end else begin
      for (int d = 0; d < NUM_DESTS; d++) begin
        if (session_start[d]) begin
          for (int s = 0; s < SLOTS; s++) begin
            if (outstanding_dest[s] == 5'(d)) outstanding[s] <= 1'b0;
          end
        end
      end
      for (int lane = 0; lane < 4; lane++) begin
        if (m_release_valid[lane]) begin
          if (!outstanding[m_release_slot[lane*14+:14]]) begin
            release_error <= 1'b1;
            release_error_slot <= m_release_slot[lane*14+:14];
          end
          outstanding[m_release_slot[lane*14+:14]] <= 1'b0;
        end
      end
      if (s_record_valid && s_record_ready) begin
        outstanding[s_record_slot] <= 1'b1;
        outstanding_dest[s_record_slot] <= s_record_dest;
      end
    end
  end

  // DROPPED RECORDS
  // The slot of a record dropped at intake is released on lane 0 when the record reaches the
  // write stage. Records yield only to continuations, so the bound of a whole 4,096-entry walk
  // is loose.
  longint drop_taken[int];
  longint oldest_drop_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      drop_taken.delete();
      oldest_drop_age <= 0;
    end else begin
      automatic longint oldest = 0;
      foreach (drop_taken[slot]) begin
        drop_taken[slot]++;
        if (drop_taken[slot] > oldest) oldest = drop_taken[slot];
      end
      oldest_drop_age <= oldest;
      for (int lane = 0; lane < 4; lane++) begin
        if (m_release_valid[lane] && drop_taken.exists(int'(m_release_slot[lane*14+:14])))
          drop_taken.delete(int'(m_release_slot[lane*14+:14]));
      end
      if (record_drop_take) drop_taken[int'(record_drop_slot)] = 0;
    end
  end

  dropped_record_released :
  assert property (@(posedge clk) disable iff (rst) oldest_drop_age < DROP_RELEASE_BOUND)
  else $error("bru_window_chk: slot of a dropped record waited %0d cycles for its release",
              oldest_drop_age);

  release_of_recorded_slot :
  assert property (@(posedge clk) disable iff (rst) !release_error)
  else
    $error(
        "bru_window_chk: release of slot %0d that is not recorded and unreleased",
        release_error_slot
    );

  // NO-COPY RETURNS
  // Reports leave the intake in the order they were taken, and every report that the pipeline
  // takes, live or not, goes back in the next cycle with its slot and kind, exactly once. The
  // intake holds two reports and the taken output one.
  localparam int NOCOPY_HELD_MAX = 3;

  logic [14:0] nocopy_model[$];  // slot and kind of the reports taken, not yet returned
  logic        nocopy_return_error;
  logic [13:0] nocopy_error_slot;
  int          nocopy_held;

  always_ff @(posedge clk) begin
    nocopy_return_error <= 1'b0;
    if (rst) begin
      nocopy_model.delete();
    end else begin
      if (m_nocopy_taken_valid) begin
        if (nocopy_model.size() == 0 ||
            nocopy_model[0] != {m_nocopy_taken_slot, m_nocopy_taken_write}) begin
          nocopy_return_error <= 1'b1;
          nocopy_error_slot   <= m_nocopy_taken_slot;
        end
        if (nocopy_model.size() != 0) void'(nocopy_model.pop_front());
      end
      if (s_nocopy_valid && s_nocopy_ready) nocopy_model.push_back({s_nocopy_slot, s_nocopy_write});
    end
  end

  assign nocopy_held = nocopy_model.size();

  nocopy_returned_in_order :
  assert property (@(posedge clk) disable iff (rst) !nocopy_return_error)
  else
    $error(
        "bru_window_chk: return of slot %0d is not the oldest report taken", nocopy_error_slot
    );

  nocopy_reports_held :
  assert property (@(posedge clk) disable iff (rst) nocopy_held <= NOCOPY_HELD_MAX)
  else $error("bru_window_chk: %0d no-copy reports held", nocopy_held);

  nocopy_take_returned :
  assert property (@(posedge clk) disable iff (rst)
      nocopy_take |=> m_nocopy_taken_valid && m_nocopy_taken_slot == $past(
      nocopy_take_slot
  ) && m_nocopy_taken_write == $past(
      nocopy_take_write
  ))
  else $error("bru_window_chk: no-copy report taken and not returned in the next cycle");

  nocopy_return_needs_take :
  assert property (@(posedge clk) disable iff (rst)
      clocked && !$past(rst) && m_nocopy_taken_valid |-> $past(
      nocopy_take
  ))
  else $error("bru_window_chk: no-copy return without a take");

  // FORWARDING
  // Every operation is written back, so the modify stage must see exactly what it made for the
  // same word or group last time. The RAMs are not reset, so neither are these models; the
  // summary bits are, and so is their model. A mismatch is flagged in the cycle after.
  logic [4*34-1:0] entry_model[int];
  logic [63:0] due_model[int];
  logic written_due[int];
  logic entry_seen_ok;
  logic due_seen_ok;
  logic summary_ok;
  int unsigned mismatch_word;
  int unsigned mismatch_group;

  always @(posedge clk) begin
    entry_seen_ok <= 1'b1;
    due_seen_ok   <= 1'b1;
    summary_ok    <= 1'b1;
    if (rst) begin
      written_due.delete();
    end else begin
      if (modify_valid && entry_model.exists(
              int'(modify_word)
          ) && modify_entry_word != entry_model[int'(modify_word)]) begin
        entry_seen_ok <= 1'b0;
        mismatch_word <= modify_word;
      end
      if (modify_valid && due_model.exists(
              int'(modify_group)
          ) && modify_due != due_model[int'(modify_group)]) begin
        due_seen_ok    <= 1'b0;
        mismatch_group <= modify_group;
      end
      foreach (written_due[group]) begin
        if (summary[group] != written_due[group]) begin
          summary_ok     <= 1'b0;
          mismatch_group <= group;
        end
      end
      if (modify_valid) begin
        entry_model[int'(modify_word)] = modify_entry_new;
        due_model[int'(modify_group)]  = modify_due_new;
      end
      if (write_valid) written_due[int'(write_group)] = |write_due;
    end
  end

  entry_forwarded :
  assert property (@(posedge clk) disable iff (rst) entry_seen_ok)
  else $error("bru_window_chk: modify stage saw a stale frame-state word %0d", mismatch_word);

  due_forwarded :
  assert property (@(posedge clk) disable iff (rst) due_seen_ok)
  else $error("bru_window_chk: modify stage saw a stale due group %0d", mismatch_group);

  summary_current :
  assert property (@(posedge clk) disable iff (rst) summary_ok)
  else $error("bru_window_chk: summary bit of group %0d differs from its due word", mismatch_group);

endmodule
