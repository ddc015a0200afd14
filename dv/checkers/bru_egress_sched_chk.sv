// Handshake, credit, history and grant assertions for bru_egress_sched.
module bru_egress_sched_chk #(
    parameter int PORT = 0,
    parameter int NUM_DESTS = 32,
    parameter int QUEUE_WORDS = 576,
    parameter int QUEUE_FRAMES = 32
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              m_cut_valid,
    input logic                              m_cut_ready,
    input logic [                       4:0] m_cut_dest,
    input logic                              s_cut_done_valid,
    input logic                              s_cut_done_ok,
    input logic [                       4:0] s_cut_done_dest,
    input logic [                      13:0] s_cut_done_length,
    input logic                              cfg_dest_we,
    input logic [                       4:0] cfg_dest_index,
    input logic                              cfg_dest_enable,
    input logic [                       1:0] cfg_dest_port,
    input logic [                       7:0] cfg_dest_weight,
    input logic [             NUM_DESTS-1:0] s_dest_ready,
    input logic [             NUM_DESTS-1:0] s_dest_window_room,
    input logic [             NUM_DESTS-1:0] s_dest_quota_room,
    input logic [             NUM_DESTS-1:0] s_dest_resolved,
    input logic [             NUM_DESTS-1:0] s_dest_halted,
    input logic                              s_pop_valid,
    input logic [                       4:0] s_pop_dest,
    input logic                              s_tick,
    input logic [             NUM_DESTS-1:0] m_dest_pop_allow,
    // internal state
    input logic [             NUM_DESTS-1:0] intake_credit,
    input logic [             NUM_DESTS-1:0] busy,
    input logic                              grant,
    input logic [     $clog2(NUM_DESTS)-1:0] grant_dest,
    input logic                              port_credit,
    input logic [ $clog2(QUEUE_WORDS+1)+1:0] free_words,
    input logic [$clog2(QUEUE_FRAMES+1)-1:0] free_frames,
    input logic                              cut_charge_push,
    input logic                              cut_charge_room,
    input logic                              tick_waiting,
    input logic                              retx_tick_waiting,
    input logic                              history_enter,
    input logic [                       5:0] history_count,
    input logic [          NUM_DESTS*20-1:0] history_bytes,
    input logic [                      19:0] history_total,
    input logic                              result_valid,
    input logic [     $clog2(NUM_DESTS)-1:0] result_dest,
    input logic [             NUM_DESTS-1:0] eligible,
    input logic                              unsent_push,
    input logic                              unsent_room,
    input logic                              credit_back,
    input logic                              unsent_valid,
    input logic                              refill_valid,
    input logic [     $clog2(NUM_DESTS)-1:0] refill_dest
);

  localparam int RESERVE_WORDS = 281;
  localparam int MAX_PAYLOAD = 8940;
  localparam int HISTORY_FRAMES = 63;

  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  // ROWS IN USE
  // Kept here from the row writes, apart from the unit's own copy.
  logic [NUM_DESTS-1:0] row_enable;
  logic [NUM_DESTS-1:0][1:0] row_port;

  always_ff @(posedge clk) begin
    if (rst) begin
      row_enable <= '0;
      row_port   <= '0;
    end else if (cfg_dest_we && cfg_dest_index < NUM_DESTS) begin
      row_enable[cfg_dest_index] <= cfg_dest_enable;
      row_port[cfg_dest_index]   <= cfg_dest_port;
    end
  end

  // RESET
  cut_idle_in_reset :
  assert property (@(posedge clk) rst |-> !m_cut_valid)
  else $error("bru_egress_sched_chk: m_cut_valid high in reset");

  credits_full_after_reset :
  assert property (@(posedge clk) clocked && $past(
      rst
  ) |-> free_words == QUEUE_WORDS && free_frames == QUEUE_FRAMES && busy == '0)
  else $error("bru_egress_sched_chk: credits or cuts not cleared by reset");

  pop_allow_idle_in_reset :
  assert property (@(posedge clk) rst |-> m_dest_pop_allow == '0)
  else $error("bru_egress_sched_chk: m_dest_pop_allow high in reset");

  // POP GATING
  // A pop takes its destination's allowance away for the three cycles until its charges are
  // in, and only enabled destinations of this port are ever allowed.
  logic [2:0] pop_seen;
  logic [2:0][4:0] pop_seen_dest;

  always_ff @(posedge clk) begin
    pop_seen <= {pop_seen[1:0], !rst && s_pop_valid && s_pop_dest < NUM_DESTS};
    pop_seen_dest <= {pop_seen_dest[1:0], s_pop_dest};
  end

  for (genvar age = 0; age < 3; age++) begin : pop_ages
    pop_closes_allow :
    assert property (@(posedge clk) disable iff (rst)
        pop_seen[age] |-> !m_dest_pop_allow[pop_seen_dest[age]])
    else
      $error(
          "bru_egress_sched_chk: destination %0d allowed %0d cycles after its pop",
          pop_seen_dest[age],
          age + 1
      );
  end

  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : allow_rows
    allow_enabled_own_port :
    assert property (@(posedge clk) disable iff (rst) clocked && !$past(
        rst
    ) && m_dest_pop_allow[dest] |-> $past(
        row_enable[dest] && row_port[dest] == PORT
    ))
    else $error("bru_egress_sched_chk: pops allowed for destination %0d off this port", dest);
  end

  // Pops never come so close together that a tick waits until the next one.
  tick_kept :
  assert property (@(posedge clk) disable iff (rst) s_tick |-> !tick_waiting && !retx_tick_waiting)
  else $error("bru_egress_sched_chk: microsecond tick lost behind pop charges");

  // CUT HANDSHAKE
  cut_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_cut_valid && !m_cut_ready |=> m_cut_valid && $stable(
      m_cut_dest
  ))
  else $error("bru_egress_sched_chk: cut request dropped or changed while waiting");

  cut_dest_range :
  assert property (@(posedge clk) disable iff (rst) m_cut_valid |-> m_cut_dest < NUM_DESTS)
  else $error("bru_egress_sched_chk: cut destination %0d out of range", m_cut_dest);

  cut_follows_grant :
  assert property (@(posedge clk) disable iff (rst) $rose(
      m_cut_valid
  ) |-> $past(
      grant
  ) && m_cut_dest == $past(
      grant_dest
  ))
  else $error("bru_egress_sched_chk: cut request without a grant");

  // GRANTS
  grant_one_cut_per_dest :
  assert property (@(posedge clk) disable iff (rst) grant |-> !busy[grant_dest])
  else $error("bru_egress_sched_chk: second cut in flight for destination %0d", grant_dest);

  grant_enabled_own_port :
  assert property (@(posedge clk) disable iff (rst)
      grant |-> row_enable[grant_dest] && row_port[grant_dest] == PORT &&
          !s_dest_halted[grant_dest])
  else
    $error(
        "bru_egress_sched_chk: grant to disabled, halted or other-port destination %0d", grant_dest
    );

  grant_eligible :
  assert property (@(posedge clk) disable iff (rst)
      grant |-> s_dest_ready[grant_dest] && s_dest_window_room[grant_dest] &&
          s_dest_quota_room[grant_dest] && s_dest_resolved[grant_dest] && intake_credit[grant_dest])
  else $error("bru_egress_sched_chk: grant to ineligible destination %0d", grant_dest);

  grant_paced :
  assert property (@(posedge clk) disable iff (rst)
      grant |-> port_credit && free_words >= RESERVE_WORDS && free_frames != 0 && !m_cut_valid)
  else $error("bru_egress_sched_chk: grant without port or queue credit");

  // CUT RESULTS
  done_for_cut_in_flight :
  assert property (@(posedge clk) disable iff (rst)
      s_cut_done_valid |-> s_cut_done_dest < NUM_DESTS && busy[s_cut_done_dest])
  else
    $error("bru_egress_sched_chk: cut result for destination %0d without a cut", s_cut_done_dest);

  done_length_range :
  assert property (@(posedge clk) disable iff (rst)
      s_cut_done_valid && s_cut_done_ok |-> s_cut_done_length <= MAX_PAYLOAD)
  else $error("bru_egress_sched_chk: cut result length %0d above the maximum", s_cut_done_length);

  // CREDITS
  words_in_range :
  assert property (@(posedge clk) disable iff (rst) free_words <= QUEUE_WORDS)
  else $error("bru_egress_sched_chk: free queue words %0d outside 0..%0d", free_words, QUEUE_WORDS);

  frames_in_range :
  assert property (@(posedge clk) disable iff (rst) free_frames <= QUEUE_FRAMES)
  else
    $error("bru_egress_sched_chk: free queue frames %0d outside 0..%0d", free_frames, QUEUE_FRAMES);

  // CHARGES
  cut_charge_kept :
  assert property (@(posedge clk) disable iff (rst) cut_charge_push |-> cut_charge_room)
  else $error("bru_egress_sched_chk: cut charge lost");

  // HISTORY
  // The history holds at most 63 frames, its total is the sum of the destinations' bytes,
  // and it changes only when a committed frame enters.
  logic [25:0] bytes_sum;

  always_comb begin
    bytes_sum = '0;
    for (int dest = 0; dest < NUM_DESTS; dest++) bytes_sum += 26'(history_bytes[dest*20+:20]);
  end

  history_held :
  assert property (@(posedge clk) disable iff (rst) history_count <= HISTORY_FRAMES)
  else $error("bru_egress_sched_chk: history holds %0d frames", history_count);

  history_total_is_sum :
  assert property (@(posedge clk) disable iff (rst) 26'(history_total) == bytes_sum)
  else
    $error(
        "bru_egress_sched_chk: history total %0d against %0d in the destinations",
        history_total,
        bytes_sum
    );

  history_only_on_commit :
  assert property (@(posedge clk) disable iff (rst) clocked && !$past(
      rst
  ) && history_total != $past(
      history_total
  ) |-> $past(
      history_enter
  ))
  else $error("bru_egress_sched_chk: history changed without a committed frame");

  // DECISION
  // A decision never outlives a history update, and it names a destination that was
  // eligible when the sweep read it, up to 16 cycles before it is used up or replaced.
  localparam int SWEEP_CYCLES = 16;
  int unsigned since_eligible[NUM_DESTS];
  logic [NUM_DESTS-1:0] eligible_seen;

  always_ff @(posedge clk) begin
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      if (rst) since_eligible[dest] <= SWEEP_CYCLES + 1;
      else if (eligible[dest]) since_eligible[dest] <= 0;
      else if (since_eligible[dest] <= SWEEP_CYCLES) since_eligible[dest] <= since_eligible[dest] + 1;
    end
  end

  always_comb begin
    for (int dest = 0; dest < NUM_DESTS; dest++)
      eligible_seen[dest] = since_eligible[dest] <= SWEEP_CYCLES;
  end
  decision_dropped_on_update :
  assert property (@(posedge clk) disable iff (rst) history_enter |=> !result_valid)
  else $error("bru_egress_sched_chk: decision kept across a history update");

  decision_range :
  assert property (@(posedge clk) disable iff (rst) result_valid |-> result_dest < NUM_DESTS)
  else $error("bru_egress_sched_chk: decision for destination %0d out of range", result_dest);

  decision_was_eligible :
  assert property (@(posedge clk) disable iff (rst) result_valid |-> eligible_seen[result_dest])
  else $error("bru_egress_sched_chk: decision for destination %0d never eligible", result_dest);

  // FRAMES NOT YET CREDITED
  // Every cut frame holds a frame credit, so the queue of their destinations never fills, and
  // every queue credit from the builder belongs to one of them.
  unsent_kept :
  assert property (@(posedge clk) disable iff (rst) unsent_push |-> unsent_room)
  else $error("bru_egress_sched_chk: destination of a cut frame lost");

  credit_for_frame :
  assert property (@(posedge clk) disable iff (rst) credit_back |-> unsent_valid)
  else $error("bru_egress_sched_chk: queue credit with no cut frame outstanding");

  // REFILL
  refill_fills :
  assert property (@(posedge clk) disable iff (rst) refill_valid |=> intake_credit[$past(
      refill_dest
  )])
  else $error("bru_egress_sched_chk: intake bucket not filled by a refill");

  // CONFIGURATION
  weight_nonzero :
  assert property (@(posedge clk) disable iff (rst) cfg_dest_we |-> cfg_dest_weight != 0)
  else $error("bru_egress_sched_chk: zero weight written");

endmodule
