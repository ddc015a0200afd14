// Handshake, credit and grant assertions for bru_egress_sched.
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
    input logic [                      15:0] cfg_dest_inv_weight,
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
    input logic                              retx_charge_push,
    input logic                              retx_charge_room,
    input logic [          NUM_DESTS*32-1:0] lead,
    input logic                              tick_waiting,
    input logic                              unsent_push,
    input logic                              unsent_room,
    input logic                              credit_back,
    input logic                              unsent_valid,
    input logic                              refill_valid,
    input logic [     $clog2(NUM_DESTS)-1:0] refill_dest
);

  localparam int RESERVE_WORDS = 281;
  localparam int MAX_PAYLOAD = 8940;
  // A tag stays within a quarter of the tag range of the virtual time, plus one frame
  // increment or one virtual-time advance for the cycle before it is clamped.
  localparam longint LEAD_LIMIT = 64'd7 << 28;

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
  // A pop takes its destination's allowance away in the next cycle, and only enabled
  // destinations of this port are ever allowed.
  logic pop_seen;
  logic [4:0] pop_seen_dest;

  always_ff @(posedge clk) begin
    pop_seen <= !rst && s_pop_valid && s_pop_dest < NUM_DESTS;
    pop_seen_dest <= s_pop_dest;
  end

  pop_closes_allow :
  assert property (@(posedge clk) disable iff (rst) pop_seen |-> !m_dest_pop_allow[pop_seen_dest])
  else $error("bru_egress_sched_chk: destination %0d still allowed after its pop", pop_seen_dest);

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
  assert property (@(posedge clk) disable iff (rst) s_tick |-> !tick_waiting)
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

  retx_charge_kept :
  assert property (@(posedge clk) disable iff (rst) retx_charge_push |-> retx_charge_room)
  else $error("bru_egress_sched_chk: retransmission charge lost");

  // TAGS
  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : tag_range
    lead_in_range :
    assert property (@(posedge clk) disable iff (rst) clocked && !$past(
        rst
    ) |-> $signed(
        lead[dest*32+:32]
    ) < LEAD_LIMIT && $signed(
        lead[dest*32+:32]
    ) > -LEAD_LIMIT)
    else $error("bru_egress_sched_chk: tag of destination %0d too far from the virtual time", dest);
  end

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
  inverse_weight_nonzero :
  assert property (@(posedge clk) disable iff (rst) cfg_dest_we |-> cfg_dest_inv_weight != 0)
  else $error("bru_egress_sched_chk: zero inverse weight written");

endmodule
