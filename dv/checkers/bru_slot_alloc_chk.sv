// Ownership, reference, quota and table assertions for bru_slot_alloc.
module bru_slot_alloc_chk #(
    parameter int NUM_SLOTS  = 16384,
    parameter int NUM_DESTS  = 32,
    parameter int WRITE_REFS = 64,
    parameter int READ_REFS  = 249,
    parameter int FIRST_REFS = 212
) (
    input logic                       clk,
    input logic                       rst,
    // configuration
    input logic                       cfg_dest_we,
    input logic [                4:0] cfg_dest_index,
    input logic [               14:0] cfg_dest_quota,
    // request and response
    input logic                       s_alloc_valid,
    input logic                       s_alloc_ready,
    input logic                       m_alloc_rsp_valid,
    input logic                       m_alloc_rsp_ok,
    input logic [               13:0] m_alloc_rsp_slot,
    input logic                       grant,
    input logic [               13:0] grant_slot,
    input logic [                4:0] grant_dest,
    input logic                       filling,
    input logic                       m_fill_done,
    input logic                       write_entry_ready,
    // events as the reference table sees them
    input logic [                3:0] release_valid,
    input logic [           4*14-1:0] release_slot,
    input logic [                4:0] drop_valid,
    input logic [           5*14-1:0] drop_slot,
    input logic                       write_done_valid,
    input logic [               13:0] write_done_slot,
    input logic                       cancel_valid,
    input logic [               13:0] cancel_slot,
    input logic [                1:0] read_ref_valid,
    input logic [           2*14-1:0] read_ref_slot,
    input logic [                1:0] read_ref_found,
    input logic                       same_take,
    input logic [                1:0] read_entry_ready,
    // frees and cancels
    input logic [                5:0] free_valid,
    input logic [           6*14-1:0] free_slot,
    input logic [            6*5-1:0] free_dest,
    input logic                       m_cancel_valid,
    input logic                       m_cancel_ready,
    input logic [               13:0] m_cancel_slot,
    input logic [   NUM_DESTS*15-1:0] occupancy,
    input logic [      NUM_DESTS-1:0] m_dest_empty,
    // free list ring
    input logic [$clog2(NUM_SLOTS):0] head,
    input logic [$clog2(NUM_SLOTS):0] cancel_done,
    input logic [$clog2(NUM_SLOTS):0] cancel_read,
    input logic [$clog2(NUM_SLOTS):0] tail
);

  localparam int LANES = 4;
  localparam int TAKE_LANES = 2;
  localparam int DROP_LANES = 5;
  localparam int FREE_LANES = 6;
  localparam int READS_MAX = 7;
  localparam int POINTER_W = $clog2(NUM_SLOTS) + 1;

  // SHADOW STATE
  // held: allocated and not yet freed; awaiting_cancel: freed, timer cancel not yet sent.
  bit held[NUM_SLOTS];
  bit awaiting_cancel[NUM_SLOTS];
  bit write_ref[NUM_SLOTS];
  bit released[NUM_SLOTS];
  int reads[NUM_SLOTS];
  int held_count[NUM_DESTS];
  int occupancy_model[NUM_DESTS];
  int freed_last[NUM_DESTS];
  int quota_now[NUM_DESTS];
  int quota_used[NUM_DESTS];
  int read_only_live;
  string failure;

  function automatic logic [13:0] lane_slot(input logic [4*14-1:0] slots, input int lane);
    return slots[lane*14+:14];
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (held[slot]) begin
        held[slot] <= 1'b0;
        awaiting_cancel[slot] <= 1'b0;
        write_ref[slot] <= 1'b0;
        released[slot] <= 1'b0;
        reads[slot] <= 0;
      end
      foreach (held_count[dest]) begin
        held_count[dest] <= 0;
        occupancy_model[dest] <= 0;
        freed_last[dest] <= 0;
        quota_now[dest] <= 0;
        quota_used[dest] <= 0;
      end
    end else begin
      automatic int freed_now  [NUM_DESTS];
      automatic int granted_now[NUM_DESTS];
      foreach (freed_now[dest]) begin
        freed_now[dest]   = 0;
        granted_now[dest] = 0;
      end

      // quota in effect for a decision one cycle after the request
      foreach (quota_used[dest]) quota_used[dest] <= quota_now[dest];
      if (cfg_dest_we) quota_now[cfg_dest_index] <= int'(cfg_dest_quota);

      // grant
      // A slot leaves the free list only after its timer cancel was accepted, so no slot is
      // handed out while a timer armed for its previous frame could still be linked.
      if (grant) begin
        a_grant_fresh :
        assert (!held[grant_slot] && !awaiting_cancel[grant_slot])
        else
          $error(
              "slot %0d handed out while held %0b or awaiting its cancel %0b",
              grant_slot,
              held[grant_slot],
              awaiting_cancel[grant_slot]
          );
        a_grant_quota :
        assert (held_count[grant_dest] < quota_used[grant_dest])
        else
          $error(
              "destination %0d granted at %0d held slots, quota %0d",
              grant_dest,
              held_count[grant_dest],
              quota_used[grant_dest]
          );
        a_grant_not_filling :
        assert (!filling)
        else $error("grant during the free list fill");
        a_grant_table :
        assert (write_entry_ready)
        else $error("grant without a free write reference entry");
        held[grant_slot] <= 1'b1;
        write_ref[grant_slot] <= 1'b1;
        released[grant_slot] <= 1'b0;
        reads[grant_slot] <= 0;
        granted_now[grant_dest] = 1;
      end

      // reference events of one cycle
      if (write_done_valid) begin
        a_write_done_ref :
        assert (held[write_done_slot] && write_ref[write_done_slot])
        else $error("write done for slot %0d without a write reference", write_done_slot);
        write_ref[write_done_slot] <= 1'b0;
      end
      if (cancel_valid) begin
        a_cancel_ref :
        assert (held[cancel_slot] && write_ref[cancel_slot] && reads[cancel_slot] == 0)
        else $error("cancel of slot %0d that is not an unused allocation", cancel_slot);
        write_ref[cancel_slot] <= 1'b0;
        released[cancel_slot]  <= 1'b1;
      end
      for (int take = 0; take < TAKE_LANES; take++) begin
        if (read_ref_valid[take]) begin
          automatic logic [13:0] take_slot = read_ref_slot[take*14+:14];
          automatic bit release_same = 1'b0;
          for (int lane = 0; lane < LANES; lane++) begin
            if (release_valid[lane] && lane_slot(release_slot, lane) == take_slot) begin
              release_same = 1'b1;
            end
          end
          a_read_ref_live :
          assert (held[take_slot] && (!released[take_slot] || release_same))
          else $error("read reference on slot %0d that is free or already released", take_slot);
          // a take that needs an entry finds one in its own stripe
          a_read_table :
          assert (read_ref_found[take] || read_entry_ready[take] || (take == 1 && same_take))
          else $error("read reference table overflow on lane %0d, slot %0d", take, take_slot);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (release_valid[lane]) begin
          a_release_held :
          assert (held[lane_slot(release_slot, lane)] && !released[lane_slot(release_slot, lane)])
          else
            $error(
                "release of slot %0d that is free or already released",
                lane_slot(
                    release_slot, lane
                )
            );
          released[lane_slot(release_slot, lane)] <= 1'b1;
        end
      end
      begin
        automatic int count[int];
        for (int take = 0; take < TAKE_LANES; take++) begin
          if (read_ref_valid[take]) begin
            automatic int slot = int'(read_ref_slot[take*14+:14]);
            if (!count.exists(slot)) count[slot] = reads[slot];
            count[slot] = count[slot] + 1;
          end
        end
        for (int lane = 0; lane < DROP_LANES; lane++) begin
          if (drop_valid[lane]) begin
            automatic int slot = int'(drop_slot[lane*14+:14]);
            if (!count.exists(slot)) count[slot] = reads[slot];
            count[slot] = count[slot] - 1;
          end
        end
        foreach (count[slot]) begin
          a_reads_range :
          assert (count[slot] >= 0 && count[slot] <= READS_MAX)
          else $error("slot %0d read references out of range: %0d", slot, count[slot]);
          reads[slot] <= count[slot];
        end
      end

      // frees
      for (int lane = 0; lane < FREE_LANES; lane++) begin
        if (free_valid[lane]) begin
          automatic logic [13:0] slot = free_slot[lane*14+:14];
          automatic logic [ 4:0] dest = free_dest[lane*5+:5];
          a_free_owned :
          assert (held[slot])
          else $error("free of slot %0d that is not allocated", slot);
          a_free_released :
          assert (released[slot] && !write_ref[slot] && reads[slot] == 0)
          else
            $error(
                "free of slot %0d: released %0b, write reference %0b, reads %0d",
                slot,
                released[slot],
                write_ref[slot],
                reads[slot]
            );
          a_free_occupancy :
          assert (held_count[dest] > freed_now[dest])
          else $error("free underflows destination %0d occupancy", dest);
          for (int other = 0; other < lane; other++) begin
            a_free_once :
            assert (!free_valid[other] || free_slot[other*14+:14] != slot)
            else $error("slot %0d freed on two lanes in one cycle", slot);
          end
          held[slot] <= 1'b0;
          awaiting_cancel[slot] <= 1'b1;
          freed_now[dest]++;
        end
      end

      // timer cancels
      if (m_cancel_valid && m_cancel_ready) begin
        a_cancel_once :
        assert (awaiting_cancel[m_cancel_slot])
        else $error("timer cancel for slot %0d that was not freed", m_cancel_slot);
        awaiting_cancel[m_cancel_slot] <= 1'b0;
      end

      // occupancy: grants count at once, frees two cycles after their free lane
      foreach (held_count[dest]) begin
        held_count[dest] <= held_count[dest] + granted_now[dest] - freed_now[dest];
        occupancy_model[dest] <= occupancy_model[dest] + granted_now[dest] - freed_last[dest];
        freed_last[dest] <= freed_now[dest];
      end
    end
  end

  // CONCURRENT OWNERSHIP AND QUOTA
  // The properties of the formal proof, on the shadow state above: a slot is handed out only
  // when nobody holds it and its last timer cancel is done, freed only after it is released
  // with no reference left, freed within FREE_BOUND cycles of that, and a destination never
  // holds more than its quota unless software lowered the quota below its holding.
  localparam int FREE_BOUND = WRITE_REFS + READ_REFS + 4;

  bit lowered[NUM_DESTS];
  int unsigned free_age[int];
  int unsigned oldest_free_age;
  int touched[$];

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (lowered[dest]) lowered[dest] <= 1'b0;
    end else if (cfg_dest_we && int'(cfg_dest_quota) < quota_now[cfg_dest_index]) begin
      lowered[cfg_dest_index] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_age.delete();
      touched.delete();
    end else begin
      foreach (touched[index]) begin
        automatic int slot = touched[index];
        if (held[slot] && released[slot] && !write_ref[slot] && reads[slot] == 0 &&
            !free_age.exists(
                slot
            )) begin
          free_age[slot] = 0;
        end
      end
      touched.delete();
      for (int lane = 0; lane < LANES; lane++) begin
        if (release_valid[lane]) touched.push_back(int'(release_slot[lane*14+:14]));
      end
      for (int lane = 0; lane < DROP_LANES; lane++) begin
        if (drop_valid[lane]) touched.push_back(int'(drop_slot[lane*14+:14]));
      end
      if (write_done_valid) touched.push_back(int'(write_done_slot));
      if (cancel_valid) touched.push_back(int'(cancel_slot));
      for (int lane = 0; lane < FREE_LANES; lane++) begin
        if (free_valid[lane]) free_age.delete(int'(free_slot[lane*14+:14]));
      end
      oldest_free_age = 0;
      foreach (free_age[slot]) begin
        free_age[slot] = free_age[slot] + 1;
        if (free_age[slot] > oldest_free_age) oldest_free_age = free_age[slot];
      end
    end
  end

  grant_fresh :
  assert property (@(posedge clk) disable iff (rst)
      grant |-> int'(grant_slot) < NUM_SLOTS && !held[grant_slot] && !awaiting_cancel[grant_slot])
  else $error("slot %0d handed out while held or awaiting its cancel", grant_slot);

  grant_under_quota :
  assert property (@(posedge clk) disable iff (rst)
      grant |-> held_count[grant_dest] < quota_used[grant_dest])
  else $error("destination %0d granted at its quota", grant_dest);

  response_held :
  assert property (@(posedge clk) disable iff (rst)
      m_alloc_rsp_valid && m_alloc_rsp_ok |-> held[m_alloc_rsp_slot])
  else $error("granted slot %0d is not held", m_alloc_rsp_slot);

  cancel_after_free :
  assert property (@(posedge clk) disable iff (rst)
      m_cancel_valid && m_cancel_ready |-> awaiting_cancel[m_cancel_slot])
  else $error("timer cancel for slot %0d that was not freed", m_cancel_slot);

  free_bound :
  assert property (@(posedge clk) disable iff (rst) oldest_free_age < FREE_BOUND)
  else $error("a released slot waited %0d cycles for its free", oldest_free_age);

  for (genvar lane = 0; lane < FREE_LANES; lane++) begin : free_lane_check
    free_given_up :
    assert property (@(posedge clk) disable iff (rst)
        free_valid[lane] |-> held[free_slot[lane*14+:14]] && released[free_slot[lane*14+:14]] &&
        !write_ref[free_slot[lane*14+:14]] && reads[free_slot[lane*14+:14]] == 0)
    else $error("slot %0d freed while held by a reference or not released", free_slot[lane*14+:14]);
  end

  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : quota_check
    occupancy_not_low :
    assert property (@(posedge clk) disable iff (rst) int'(occupancy[dest*15+:15]) >= held_count[dest])
    else $error("destination %0d occupancy below its held slots", dest);

    // The flag may stay low a few cycles longer than needed, but never rises early.
    empty_holds_nothing :
    assert property (@(posedge clk) disable iff (rst)
        m_dest_empty[dest] |-> held_count[dest] == 0 && occupancy[dest*15+:15] == '0)
    else
      $error("destination %0d reads empty holding %0d slots, occupancy %0d", dest,
             held_count[dest], occupancy[dest*15+:15]);

    grant_clears_empty :
    assert property (@(posedge clk) disable iff (rst)
        grant && grant_dest == 5'(dest) |=> !m_dest_empty[dest])
    else $error("destination %0d reads empty in the cycle after a grant", dest);

    held_within_quota :
    assert property (@(posedge clk) disable iff (rst) !lowered[dest] |-> held_count[dest] <= quota_now[dest])
    else
      $error("destination %0d holds %0d slots, quota %0d", dest, held_count[dest], quota_now[dest]);
  end

  // OCCUPANCY OUTPUT
  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  always_ff @(posedge clk) begin
    if (!rst && clocked && !$past(rst)) begin
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        a_occupancy :
        assert (int'(occupancy[dest*15+:15]) == occupancy_model[dest])
        else
          $error(
              "destination %0d occupancy %0d, expected %0d",
              dest,
              occupancy[dest*15+:15],
              occupancy_model[dest]
          );
      end
    end
  end

  // FREE LIST RING
  logic [POINTER_W-1:0] allocatable;
  logic [POINTER_W-1:0] cancel_queued;
  logic [POINTER_W-1:0] waiting;
  logic [POINTER_W-1:0] listed;
  assign allocatable = cancel_done - head;
  assign cancel_queued = cancel_read - cancel_done;
  assign waiting = tail - cancel_read;
  assign listed = tail - head;

  ring_bound :
  assert property (@(posedge clk) disable iff (rst) listed <= NUM_SLOTS)
  else $error("free list holds %0d slots", listed);

  ring_order :
  assert property (@(posedge clk) disable iff (rst)
      int'(allocatable) + int'(cancel_queued) + int'(waiting) == int'(listed))
  else $error("free list pointers out of order");

  no_free_while_filling :
  assert property (@(posedge clk) disable iff (rst) filling |-> free_valid == '0)
  else $error("free during the fill");

  // HANDSHAKES
  cancel_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_cancel_valid && !m_cancel_ready |=> m_cancel_valid && $stable(
      m_cancel_slot
  ))
  else $error("m_cancel dropped or changed before m_cancel_ready");

  response_follows_request :
  assert property (@(posedge clk) disable iff (rst)
      s_alloc_valid && s_alloc_ready |-> ##2 m_alloc_rsp_valid)
  else $error("slot request not answered two cycles later");

  response_needs_request :
  assert property (@(posedge clk) disable iff (rst) m_alloc_rsp_valid |-> $past(
      s_alloc_valid && s_alloc_ready, 2
  ))
  else $error("slot response without a request");

  refused_while_filling :
  assert property (@(posedge clk) disable iff (rst) m_alloc_rsp_valid && $past(
      filling
  ) |-> !m_alloc_rsp_ok)
  else $error("slot granted while the free list was filling");

  reset_outputs :
  assert property (@(posedge clk) rst |-> !m_cancel_valid && !s_alloc_ready && !m_alloc_rsp_valid &&
                   !m_fill_done)
  else $error("valid or ready output high during reset");

  fill_done_follows_fill :
  assert property (@(posedge clk) disable iff (rst) m_fill_done == !filling)
  else $error("fill done %0b while the fill flag is %0b", m_fill_done, filling);

endmodule
