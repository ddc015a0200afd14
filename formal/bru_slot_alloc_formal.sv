// Slot ownership and quota proof harness for bru_slot_alloc at a small slot count.
module bru_slot_alloc_formal #(
    parameter SLOT_W     = 5,
    parameter NUM_SLOTS  = 16,
    parameter NUM_DESTS  = 2,
    parameter WRITE_REFS = 2,
    parameter READ_REFS  = 3,
    parameter FIRST_REFS = 1
) (
    input logic                clk,
    input logic                rst,
    input logic                cfg_dest_we,
    input logic [         4:0] cfg_dest_index,
    input logic [        14:0] cfg_dest_quota,
    input logic                s_alloc_valid,
    input logic [         4:0] s_alloc_dest,
    input logic                s_cancel_valid,
    input logic [        13:0] s_cancel_slot,
    input logic                s_write_done_valid,
    input logic [        13:0] s_write_done_slot,
    input logic [         3:0] s_release_valid,
    input logic [4*SLOT_W-1:0] s_release_slot,
    input logic [     4*5-1:0] s_release_dest,
    input logic [         1:0] s_read_ref_valid,
    input logic [2*SLOT_W-1:0] s_read_ref_slot,
    input logic [         4:0] s_read_drop_valid,
    input logic [5*SLOT_W-1:0] s_read_drop_slot,
    input logic                m_cancel_ready
);

  // The shared definitions hold every field of the block and most are not used here.
  `include "bru_defs.vh"

  // The slot width of the proof is set in the copy of the definitions that the proof reads.
  if (SLOT_W != BRU_SLOT_W) begin : slot_width_check
    $error("SLOT_W %0d differs from BRU_SLOT_W %0d", SLOT_W, BRU_SLOT_W);
  end

  localparam LANES = 4;
  localparam TAKE_LANES = 2;
  localparam DROP_LANES = 5;
  localparam READS_MAX = 3;

  logic                    s_alloc_ready;
  logic                    m_alloc_rsp_valid;
  logic                    m_alloc_rsp_ok;
  logic [            13:0] m_alloc_rsp_slot;
  logic                    m_cancel_valid;
  logic [            13:0] m_cancel_slot;
  logic [   NUM_DESTS-1:0] m_dest_room;
  logic [NUM_DESTS*15-1:0] m_dest_occupancy;
  logic                    m_fill_done;

  bru_slot_alloc #(
      .NUM_SLOTS (NUM_SLOTS),
      .NUM_DESTS (NUM_DESTS),
      .WRITE_REFS(WRITE_REFS),
      .READ_REFS (READ_REFS),
      .FIRST_REFS(FIRST_REFS)
  ) alloc (
      .clk               (clk),
      .rst               (rst),
      .cfg_dest_we       (cfg_dest_we),
      .cfg_dest_index    (cfg_dest_index),
      .cfg_dest_quota    (cfg_dest_quota),
      .s_alloc_valid     (s_alloc_valid),
      .s_alloc_ready     (s_alloc_ready),
      .s_alloc_dest      (s_alloc_dest),
      .m_alloc_rsp_valid (m_alloc_rsp_valid),
      .m_alloc_rsp_ok    (m_alloc_rsp_ok),
      .m_alloc_rsp_slot  (m_alloc_rsp_slot),
      .s_cancel_valid    (s_cancel_valid),
      .s_cancel_slot     (s_cancel_slot),
      .s_write_done_valid(s_write_done_valid),
      .s_write_done_slot (s_write_done_slot),
      .s_release_valid   (s_release_valid),
      .s_release_slot    (s_release_slot),
      .s_release_dest    (s_release_dest),
      .s_read_ref_valid  (s_read_ref_valid),
      .s_read_ref_slot   (s_read_ref_slot),
      .s_read_drop_valid (s_read_drop_valid),
      .s_read_drop_slot  (s_read_drop_slot),
      .m_cancel_valid    (m_cancel_valid),
      .m_cancel_ready    (m_cancel_ready),
      .m_cancel_slot     (m_cancel_slot),
      .m_dest_room       (m_dest_room),
      .m_dest_occupancy  (m_dest_occupancy),
      .m_fill_done       (m_fill_done)
  );

  // INTERNAL VIEW
  wire                 grant = alloc.grant;
  wire  [  SLOT_W-1:0] grant_slot = alloc.slot;
  wire  [         4:0] grant_dest = alloc.request_dest_reg;
  wire  [         5:0] free_valid = alloc.free_valid;
  wire  [6*SLOT_W-1:0] free_slot = alloc.free_slot;

  // RESET AT START
  logic                started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // SLOT MODEL
  // owned: granted and not yet on a free lane; given_up: the environment released it and
  // dropped its last reference; awaiting_cancel: freed, timer cancel not yet accepted.
  localparam FREE_LANES = 6;
  localparam FREE_BOUND = WRITE_REFS + READ_REFS + 4;

  logic [NUM_SLOTS-1:0] owned;
  logic [NUM_SLOTS-1:0] given_up;
  logic [NUM_SLOTS-1:0] awaiting_cancel;
  logic [NUM_SLOTS-1:0] write_ref;
  logic [NUM_SLOTS-1:0] released;
  logic [          1:0] reads           [NUM_SLOTS];
  logic [          4:0] owner           [NUM_SLOTS];
  logic [          3:0] free_wait       [NUM_SLOTS];

  // this cycle's events per slot
  logic [NUM_SLOTS-1:0] release_now;
  logic [NUM_SLOTS-1:0] cancel_now;
  logic [NUM_SLOTS-1:0] write_done_now;
  logic [          2:0] take_now        [NUM_SLOTS];
  logic [          3:0] drop_now        [NUM_SLOTS];
  logic [          3:0] reads_after     [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] write_after;
  logic [NUM_SLOTS-1:0] released_after;
  logic [NUM_SLOTS-1:0] giving_up;
  logic [NUM_SLOTS-1:0] freed_now;
  logic [          2:0] free_hits       [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] usable;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      usable[slot] = owned[slot] && !given_up[slot];
      release_now[slot] = 1'b0;
      cancel_now[slot] = s_cancel_valid && s_cancel_slot == slot;
      write_done_now[slot] = s_write_done_valid && s_write_done_slot == slot;
      take_now[slot] = '0;
      drop_now[slot] = '0;
      free_hits[slot] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (s_release_valid[lane] && s_release_slot[lane*SLOT_W+:SLOT_W] == slot)
          release_now[slot] = 1'b1;
      end
      for (int lane = 0; lane < TAKE_LANES; lane++) begin
        if (s_read_ref_valid[lane] && s_read_ref_slot[lane*SLOT_W+:SLOT_W] == slot) begin
          take_now[slot] = take_now[slot] + 1'b1;
        end
      end
      for (int lane = 0; lane < DROP_LANES; lane++) begin
        if (s_read_drop_valid[lane] && s_read_drop_slot[lane*SLOT_W+:SLOT_W] == slot) begin
          drop_now[slot] = drop_now[slot] + 1'b1;
        end
      end
      for (int lane = 0; lane < FREE_LANES; lane++) begin
        if (free_valid[lane] && free_slot[lane*SLOT_W+:SLOT_W] == slot)
          free_hits[slot] = free_hits[slot] + 1'b1;
      end
      freed_now[slot] = free_hits[slot] != 0;
      reads_after[slot] = {2'b00, reads[slot]} + {1'b0, take_now[slot]} - drop_now[slot];
      write_after[slot] = write_ref[slot] && !write_done_now[slot] && !cancel_now[slot];
      released_after[slot] = released[slot] || release_now[slot] || cancel_now[slot];
      giving_up[slot] = usable[slot] && released_after[slot] && !write_after[slot] &&
          reads_after[slot] == 0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      owned           <= '0;
      given_up        <= '0;
      awaiting_cancel <= '0;
      write_ref       <= '0;
      released        <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        reads[slot]     <= '0;
        free_wait[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (usable[slot]) begin
          write_ref[slot] <= write_after[slot];
          released[slot]  <= released_after[slot];
          reads[slot]     <= reads_after[slot][1:0];
        end
        if (giving_up[slot]) given_up[slot] <= 1'b1;
        free_wait[slot] <= (given_up[slot] && !freed_now[slot]) ? free_wait[slot] + 1'b1 : '0;
        if (freed_now[slot]) begin
          owned[slot]           <= 1'b0;
          given_up[slot]        <= 1'b0;
          awaiting_cancel[slot] <= 1'b1;
        end
        if (m_cancel_valid && m_cancel_ready && m_cancel_slot == slot) begin
          awaiting_cancel[slot] <= 1'b0;
        end
        if (grant && grant_slot == slot) begin
          owned[slot]     <= 1'b1;
          given_up[slot]  <= 1'b0;
          write_ref[slot] <= 1'b1;
          released[slot]  <= 1'b0;
          reads[slot]     <= '0;
          owner[slot]     <= grant_dest;
        end
      end
    end
  end

  // ENVIRONMENT
  // Events name only slots the environment owns, and follow the reference rules of the
  // specification. The read path keeps its references within the read half of the table, which
  // the design does not check, so a take that needs a new entry is assumed to find one.
  logic event_legal;
  always_comb begin
    event_legal = 1'b1;
    if (s_alloc_valid && s_alloc_dest >= NUM_DESTS) event_legal = 1'b0;
    if (cfg_dest_we && cfg_dest_index >= NUM_DESTS) event_legal = 1'b0;
    if (s_cancel_valid && s_cancel_slot >= NUM_SLOTS) event_legal = 1'b0;
    if (s_write_done_valid && s_write_done_slot >= NUM_SLOTS) event_legal = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (s_release_valid[lane] && s_release_slot[lane*SLOT_W+:SLOT_W] >= NUM_SLOTS)
        event_legal = 1'b0;
      for (int other = 0; other < lane; other++) begin
        if (s_release_valid[lane] && s_release_valid[other] &&
            s_release_slot[lane*SLOT_W+:SLOT_W] == s_release_slot[other*SLOT_W+:SLOT_W]) begin
          event_legal = 1'b0;
        end
      end
    end
    for (int lane = 0; lane < TAKE_LANES; lane++) begin
      if (s_read_ref_valid[lane] && s_read_ref_slot[lane*SLOT_W+:SLOT_W] >= NUM_SLOTS)
        event_legal = 1'b0;
    end
    for (int lane = 0; lane < DROP_LANES; lane++) begin
      if (s_read_drop_valid[lane] && s_read_drop_slot[lane*SLOT_W+:SLOT_W] >= NUM_SLOTS) begin
        event_legal = 1'b0;
      end
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!usable[slot] && (release_now[slot] || cancel_now[slot] || write_done_now[slot] ||
                           take_now[slot] != 0 || drop_now[slot] != 0)) begin
        event_legal = 1'b0;
      end
      if (cancel_now[slot] && (!write_ref[slot] || released[slot] || reads[slot] != 0 ||
                               release_now[slot] || write_done_now[slot] ||
                               take_now[slot] != 0 || drop_now[slot] != 0)) begin
        event_legal = 1'b0;
      end
      if (write_done_now[slot] && !write_ref[slot]) event_legal = 1'b0;
      if (release_now[slot] && released[slot]) event_legal = 1'b0;
      if (take_now[slot] != 0 && released[slot]) event_legal = 1'b0;
      if ({1'b0, drop_now[slot]} > {2'b00, reads[slot]} + {1'b0, take_now[slot]}) begin
        event_legal = 1'b0;
      end
      if (reads_after[slot] > READS_MAX) event_legal = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (s_release_valid[lane] && s_release_slot[lane*SLOT_W+:SLOT_W] == slot &&
            s_release_dest[lane*5+:5] != owner[slot]) begin
          event_legal = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (started && !rst) begin
      assume (event_legal);
      for (int lane = 0; lane < TAKE_LANES; lane++) begin
        if (alloc.read_ref_valid_reg[lane]) begin
          assume (alloc.references.take_read_found[lane] ||
                  (lane == 0 ? alloc.references.pop_candidate_valid_reg :
                               alloc.references.first_candidate_valid_reg) ||
                  (lane == 1 && alloc.references.same_take));
        end
      end
    end
  end

  // QUOTAS
  // quota_model follows the quota rows; a grant is decided against the row as it stood in the
  // cycle of the request. lowered marks a destination whose quota was set below its holding.
  logic [         14:0] quota_model   [NUM_DESTS];
  logic [         14:0] quota_request [NUM_DESTS];
  logic [         14:0] quota_decision[NUM_DESTS];
  logic [NUM_DESTS-1:0] lowered;
  logic [         14:0] held          [NUM_DESTS];

  always_comb begin
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      held[dest] = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (owned[slot] && owner[slot] == dest) held[dest] = held[dest] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      lowered <= '0;
      for (int dest = 0; dest < NUM_DESTS; dest++) quota_model[dest] <= '0;
    end else begin
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        if (cfg_dest_we && cfg_dest_index == dest) begin
          quota_model[dest] <= cfg_dest_quota;
          if (cfg_dest_quota < quota_model[dest]) lowered[dest] <= 1'b1;
        end
      end
    end
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      quota_request[dest]  <= quota_model[dest];
      quota_decision[dest] <= quota_request[dest];
    end
  end

  // OWNERSHIP
  // A slot is handed out only while nobody owns it and after the timer cancel of its last use,
  // and freed exactly once, only after it was given up and within FREE_BOUND cycles of that.
  always_comb begin
    if (started && !rst) begin
      if (grant) begin
        grant_in_range : assert (grant_slot < NUM_SLOTS);
        grant_fresh : assert (!owned[grant_slot] && !awaiting_cancel[grant_slot]);
        grant_under_quota :
        assert (grant_dest < NUM_DESTS && held[grant_dest] < quota_request[grant_dest]);
      end
      if (m_alloc_rsp_valid && m_alloc_rsp_ok) begin
        response_owned : assert (owned[m_alloc_rsp_slot]);
      end
      if (m_cancel_valid && m_cancel_ready) begin
        cancel_once : assert (m_cancel_slot < NUM_SLOTS && awaiting_cancel[m_cancel_slot]);
      end
      for (int lane = 0; lane < FREE_LANES; lane++) begin
        if (free_valid[lane]) assert (free_slot[lane*SLOT_W+:SLOT_W] < NUM_SLOTS);
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (freed_now[slot]) assert (given_up[slot] && free_hits[slot] == 1);
        assert (free_wait[slot] < FREE_BOUND);
      end
      for (int dest = 0; dest < NUM_DESTS; dest++) begin
        assert (m_dest_occupancy[dest*15+:15] >= held[dest]);
        if (!lowered[dest]) assert (held[dest] <= quota_model[dest]);
      end
    end
  end

endmodule
