// Per-port retransmit pumps that pick a destination and a due group for each pop.
module bru_window_pump (
    clk,
    rst,
    run,
    s_pump_room,
    dest_pop_hold,
    dest_port,
    dest_due_any,
    dest_base,
    dest_gen,
    dest_region_base,
    dest_region_log2,
    summary,
    pump_miss_valid,
    pump_redirect_valid,
    pump_event_port,
    pump_event_dest,
    read_done_valid,
    read_done_port,
    pop_op_valid,
    pop_op_ready,
    pop_op_port,
    pop_op_dest,
    pop_op_gen,
    pop_op_group,
    pop_op_base_group,
    pop_op_offset,
    pop_op_others,
    dest_pop_pending
);

  // The shared definitions are included whole, and most of them are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // SIZES
  parameter NUM_DESTS = 1 << BRU_DEST_W;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam NUM_PORTS = 1 << BRU_PORT_W;
  localparam GROUP_W = BRU_POS_W - 6;
  localparam GROUPS = 1 << GROUP_W;
  localparam BIT_W = 6;
  localparam CHUNK_W = GROUP_W - BIT_W;  // a region lies inside one chunk of 64 groups
  localparam GEN_W = 2;
  localparam LOG2_W = 4;

  input wire clk;
  input wire rst;
  input wire run;
  input wire [NUM_PORTS-1:0] s_pump_room;
  // DESTINATION STATE
  input wire [NUM_DESTS-1:0] dest_pop_hold;
  input wire [NUM_DESTS*BRU_PORT_W-1:0] dest_port;
  input wire [NUM_DESTS-1:0] dest_due_any;
  input wire [NUM_DESTS*BRU_SEQ_W-1:0] dest_base;
  input wire [NUM_DESTS*GEN_W-1:0] dest_gen;
  input wire [NUM_DESTS*BRU_POS_W-1:0] dest_region_base;
  input wire [NUM_DESTS*LOG2_W-1:0] dest_region_log2;
  input wire [GROUPS-1:0] summary;
  // POP OUTCOMES
  input wire pump_miss_valid;
  input wire pump_redirect_valid;
  input wire [BRU_PORT_W-1:0] pump_event_port;
  input wire [BRU_DEST_W-1:0] pump_event_dest;
  input wire read_done_valid;
  input wire [BRU_PORT_W-1:0] read_done_port;
  // POP OPERATIONS
  output wire pop_op_valid;
  input wire pop_op_ready;
  output wire [BRU_PORT_W-1:0] pop_op_port;
  output wire [BRU_DEST_W-1:0] pop_op_dest;
  output wire [GEN_W-1:0] pop_op_gen;
  output wire [GROUP_W-1:0] pop_op_group;
  output wire pop_op_base_group;
  output wire [BIT_W-1:0] pop_op_offset;
  output wire pop_op_others;
  // DESTINATIONS WITH A POP ON ITS WAY
  output reg [NUM_DESTS-1:0] dest_pop_pending;

  // FIRST SET BIT
  function [BIT_W:0] first_set;
    input [BRU_BITMAP_W-1:0] vector;
    integer position;
    begin
      first_set = {1'b0, {BIT_W{1'b0}}};
      for (position = BRU_BITMAP_W - 1; position >= 0; position = position - 1) begin
        if (vector[position]) begin
          first_set = {1'b1, position[BIT_W-1:0]};
        end
      end
    end
  endfunction

  // PUMP STATE
  // A port has one pop outstanding, from its selection until the pop misses or its read
  // descriptor is taken, so s_pump_room is sampled again only after the read was handed over.
  reg     [   NUM_PORTS-1:0] busy_reg;
  reg     [   NUM_PORTS-1:0] redirect_reg;
  reg     [  BRU_DEST_W-1:0] redirect_dest_reg[0:NUM_PORTS-1];

  // DESTINATION CANDIDATES
  reg     [   NUM_DESTS-1:0] candidate        [0:NUM_PORTS-1];
  wire    [DEST_INDEX_W-1:0] dest_grant_index [0:NUM_PORTS-1];
  wire    [   NUM_PORTS-1:0] dest_grant_valid;
  reg     [   NUM_PORTS-1:0] port_request;
  wire    [   NUM_PORTS-1:0] port_grant;
  wire    [  BRU_PORT_W-1:0] port_grant_index;
  wire                       port_grant_valid;
  wire                       s1_free;
  integer                    d;
  integer                    p;

  always @* begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      for (d = 0; d < NUM_DESTS; d = d + 1) begin
        candidate[p][d] = !dest_pop_hold[d] && dest_due_any[d] &&
            (dest_port[d*BRU_PORT_W+:BRU_PORT_W] == p[BRU_PORT_W-1:0]);
      end
      port_request[p] = redirect_reg[p] || (!busy_reg[p] && s_pump_room[p] && dest_grant_valid[p]);
    end
  end

  wire select = run && s1_free && port_grant_valid;

  genvar g;
  // Only the index of a destination grant is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_DESTS-1:0] dest_grant_unused[0:NUM_PORTS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : port_pump
      bru_rr_arbiter #(
          .COUNT(NUM_DESTS)
      ) dest_arbiter (
          .clk        (clk),
          .rst        (rst),
          .request    (candidate[g]),
          .advance    (select && port_grant[g] && !redirect_reg[g]),
          .grant      (dest_grant_unused[g]),
          .grant_index(dest_grant_index[g]),
          .grant_valid(dest_grant_valid[g])
      );
    end
  endgenerate

  bru_rr_arbiter #(
      .COUNT(NUM_PORTS)
  ) port_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (port_request),
      .advance    (select),
      .grant      (port_grant),
      .grant_index(port_grant_index),
      .grant_valid(port_grant_valid)
  );

  // SELECTION STAGE
  reg                     s1_valid;
  reg  [  BRU_PORT_W-1:0] s1_port;
  reg  [  BRU_DEST_W-1:0] s1_dest;
  reg                     s1_skip;

  // GROUP MASK STAGE
  reg                     s2_valid;
  reg  [  BRU_PORT_W-1:0] s2_port;
  reg  [  BRU_DEST_W-1:0] s2_dest;
  reg  [       GEN_W-1:0] s2_gen;
  reg  [     CHUNK_W-1:0] s2_chunk;
  reg  [       BIT_W-1:0] s2_base_group;
  reg  [       BIT_W-1:0] s2_offset;
  reg                     s2_base_set;
  reg  [BRU_BITMAP_W-1:0] s2_others;
  reg  [BRU_BITMAP_W-1:0] s2_after;

  // CHOICE STAGE
  reg                     s3_valid;
  reg  [  BRU_PORT_W-1:0] s3_port;
  reg  [  BRU_DEST_W-1:0] s3_dest;
  reg  [       GEN_W-1:0] s3_gen;
  reg  [     GROUP_W-1:0] s3_group;
  reg                     s3_base_group;
  reg  [       BIT_W-1:0] s3_offset;
  reg                     s3_others;

  wire                    s3_advance = s3_valid && pop_op_ready;
  wire                    s2_advance = s2_valid && (!s3_valid || s3_advance);
  wire                    s1_advance = s1_valid && (!s2_valid || s2_advance);
  assign s1_free = !s1_valid || s1_advance;

  // Groups of the region other than the group of base, and those of them after it.
  // Positions inside the chunk of 64 groups are 12 bits: group, then entry in the group.
  wire [CHUNK_W-1:0] s1_chunk = dest_region_base[s1_dest*BRU_POS_W+2*BIT_W+:CHUNK_W];
  wire [2*BIT_W-1:0] s1_region_low = dest_region_base[s1_dest*BRU_POS_W+:2*BIT_W];
  wire [LOG2_W-1:0] s1_log2 = dest_region_log2[s1_dest*LOG2_W+:LOG2_W];
  wire [2*BIT_W-1:0] s1_base_low = dest_base[s1_dest*BRU_SEQ_W+:2*BIT_W];
  wire [2*BIT_W-1:0] s1_mask = ~({2 * BIT_W{1'b1}} << s1_log2);
  wire [2*BIT_W-1:0] s1_base_pos = (s1_region_low & ~s1_mask) | (s1_base_low & s1_mask);
  wire [BIT_W-1:0] s1_base_group = s1_base_pos[BIT_W+:BIT_W];
  wire [BIT_W-1:0] s1_group_mask = s1_mask[BIT_W+:BIT_W];
  wire [BIT_W-1:0] s1_region_group = s1_region_low[BIT_W+:BIT_W];
  wire [BRU_BITMAP_W-1:0] s1_summary = summary[s1_chunk*BRU_BITMAP_W+:BRU_BITMAP_W];
  reg [BRU_BITMAP_W-1:0] s1_region_groups;
  integer m;

  always @* begin
    for (m = 0; m < BRU_BITMAP_W; m = m + 1) begin
      s1_region_groups[m] = ((m[BIT_W-1:0] ^ s1_region_group) & ~s1_group_mask) == {BIT_W{1'b0}};
    end
  end

  wire [BRU_BITMAP_W-1:0] s1_base_bit = {{(BRU_BITMAP_W - 1) {1'b0}}, 1'b1} << s1_base_group;
  wire [BRU_BITMAP_W-1:0] s1_others = s1_summary & s1_region_groups & ~s1_base_bit;
  wire [BRU_BITMAP_W-1:0] s1_after = s1_others & ({BRU_BITMAP_W{1'b1}} << s1_base_group);

  wire [BIT_W:0] s2_first_after = first_set(s2_after);
  wire [BIT_W:0] s2_first_other = first_set(s2_others);
  wire s2_others_any = s2_first_other[BIT_W];
  wire [BIT_W-1:0] s2_other_group = s2_first_after[BIT_W] ? s2_first_after[BIT_W-1:0] :
      s2_first_other[BIT_W-1:0];
  wire s2_found = s2_base_set || s2_others_any;
  wire s2_cancel = s2_advance && !s2_found;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      if (s1_free) begin
        s1_valid <= select;
      end
      if (!s2_valid || s2_advance) begin
        s2_valid <= s1_valid;
      end
      if (!s3_valid || s3_advance) begin
        s3_valid <= s2_valid && s2_found;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_free) begin
      s1_port <= port_grant_index;
      s1_dest <= redirect_reg[port_grant_index] ? redirect_dest_reg[port_grant_index] :
          {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, dest_grant_index[port_grant_index]};
      s1_skip <= redirect_reg[port_grant_index];
    end
    if (!s2_valid || s2_advance) begin
      s2_port       <= s1_port;
      s2_dest       <= s1_dest;
      s2_gen        <= dest_gen[s1_dest*GEN_W+:GEN_W];
      s2_chunk      <= s1_chunk;
      s2_base_group <= s1_base_group;
      s2_offset     <= s1_base_pos[BIT_W-1:0];
      s2_base_set   <= s1_summary[s1_base_group] && !s1_skip;
      s2_others     <= s1_others;
      s2_after      <= s1_after;
    end
    if (!s3_valid || s3_advance) begin
      s3_port       <= s2_port;
      s3_dest       <= s2_dest;
      s3_gen        <= s2_gen;
      s3_group      <= {s2_chunk, s2_base_set ? s2_base_group : s2_other_group};
      s3_base_group <= s2_base_set;
      s3_offset     <= s2_offset;
      s3_others     <= s2_others_any;
    end
  end

  // PUMP STATE UPDATE
  always @(posedge clk) begin
    if (rst) begin
      busy_reg     <= {NUM_PORTS{1'b0}};
      redirect_reg <= {NUM_PORTS{1'b0}};
    end else begin
      for (p = 0; p < NUM_PORTS; p = p + 1) begin
        if (select && port_grant[p]) begin
          busy_reg[p]     <= 1'b1;
          redirect_reg[p] <= 1'b0;
        end else begin
          if ((s2_cancel && (s2_port == p[BRU_PORT_W-1:0])) ||
              (pump_miss_valid && (pump_event_port == p[BRU_PORT_W-1:0])) ||
              (read_done_valid && (read_done_port == p[BRU_PORT_W-1:0]))) begin
            busy_reg[p] <= 1'b0;
          end
          if (pump_redirect_valid && (pump_event_port == p[BRU_PORT_W-1:0])) begin
            redirect_reg[p] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (pump_redirect_valid && (pump_event_port == p[BRU_PORT_W-1:0])) begin
        redirect_dest_reg[p] <= pump_event_dest;
      end
    end
  end

  // PENDING POPS
  always @* begin
    for (d = 0; d < NUM_DESTS; d = d + 1) begin
      dest_pop_pending[d] = (s1_valid && (s1_dest == d[BRU_DEST_W-1:0])) ||
          (s2_valid && (s2_dest == d[BRU_DEST_W-1:0])) ||
          (s3_valid && (s3_dest == d[BRU_DEST_W-1:0]));
    end
  end

  assign pop_op_valid      = s3_valid;
  assign pop_op_port       = s3_port;
  assign pop_op_dest       = s3_dest;
  assign pop_op_gen        = s3_gen;
  assign pop_op_group      = s3_group;
  assign pop_op_base_group = s3_base_group;
  assign pop_op_offset     = s3_offset;
  assign pop_op_others     = s3_others;

endmodule
