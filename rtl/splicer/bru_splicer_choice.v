// Cut request intake and round-robin choice of a frame-ready stream of the destination.
module bru_splicer_choice (
    clk,
    rst,
    s_cut_valid,
    s_cut_ready,
    s_cut_dest,
    s_stream_ready,
    s_stream_dest,
    s_accept_valid,
    s_accept_stream,
    s_release_valid,
    s_release_dest,
    s_release_stream,
    s_release_pointer,
    m_choice_valid,
    m_choice_ready,
    m_choice_port,
    m_choice_dest,
    m_choice_found,
    m_choice_stream,
    m_choice_pointer
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORTS = 4;
  localparam STREAMS = 64;
  parameter DESTS = 32;
  localparam GROUP_SIZE = 16;
  localparam GROUPS = STREAMS / GROUP_SIZE;
  localparam GROUP_W = 2;
  localparam MEMBER_W = 4;
  localparam CHOICE_W = BRU_PORT_W + BRU_DEST_W + 1 + 2 * BRU_STREAM_W;

  input wire clk;
  input wire rst;
  input wire [PORTS-1:0] s_cut_valid;
  output wire [PORTS-1:0] s_cut_ready;
  input wire [PORTS*BRU_DEST_W-1:0] s_cut_dest;
  input wire [STREAMS-1:0] s_stream_ready;
  input wire [STREAMS*BRU_DEST_W-1:0] s_stream_dest;
  input wire s_accept_valid;  // the ingress took a cut of this stream
  input wire [BRU_STREAM_W-1:0] s_accept_stream;
  input wire s_release_valid;  // a chosen cut was refused
  input wire [BRU_DEST_W-1:0] s_release_dest;
  input wire [BRU_STREAM_W-1:0] s_release_stream;
  input wire [BRU_STREAM_W-1:0] s_release_pointer;
  output wire m_choice_valid;
  input wire m_choice_ready;
  output wire [BRU_PORT_W-1:0] m_choice_port;
  output wire [BRU_DEST_W-1:0] m_choice_dest;
  output wire m_choice_found;
  output wire [BRU_STREAM_W-1:0] m_choice_stream;
  output wire [BRU_STREAM_W-1:0] m_choice_pointer;  // round-robin pointer before the choice

  // FIRST SET BIT
  function [MEMBER_W-1:0] first_member;
    input [GROUP_SIZE-1:0] vector;
    integer member;
    begin
      first_member = {MEMBER_W{1'b0}};
      for (member = GROUP_SIZE - 1; member >= 0; member = member - 1) begin
        if (vector[member]) begin
          first_member = member[MEMBER_W-1:0];
        end
      end
    end
  endfunction

  // STAGE REGISTERS
  reg                              take_valid_reg;
  reg     [        BRU_PORT_W-1:0] take_port_reg;
  reg     [        BRU_DEST_W-1:0] take_dest_reg;
  reg                              mask_valid_reg;
  reg     [        BRU_PORT_W-1:0] mask_port_reg;
  reg     [        BRU_DEST_W-1:0] mask_dest_reg;
  reg     [           STREAMS-1:0] mask_reg;
  reg     [      BRU_STREAM_W-1:0] mask_pointer_reg;
  reg                              group_valid_reg;
  reg     [        BRU_PORT_W-1:0] group_port_reg;
  reg     [        BRU_DEST_W-1:0] group_dest_reg;
  reg     [      BRU_STREAM_W-1:0] group_pointer_reg;
  reg     [            GROUPS-1:0] group_any_after_reg;
  reg     [   GROUPS*MEMBER_W-1:0] group_first_after_reg;
  reg     [            GROUPS-1:0] group_any_reg;
  reg     [   GROUPS*MEMBER_W-1:0] group_first_reg;

  // ROUND-ROBIN STATE
  reg     [DESTS*BRU_STREAM_W-1:0] pointer_reg;
  reg     [DESTS*BRU_STREAM_W-1:0] pointer_next;
  reg     [           STREAMS-1:0] pending_reg;  // chosen and not yet taken by the ingress
  reg     [           STREAMS-1:0] pending_next;
  reg                              accept_valid_reg;
  reg     [      BRU_STREAM_W-1:0] accept_stream_reg;

  wire                             advance;

  // PORT ARBITRATION
  // A request waits while an older request for its destination has not yet moved the pointer.
  reg     [             PORTS-1:0] hazard;
  integer                          port;

  always @* begin
    for (port = 0; port < PORTS; port = port + 1) begin
      hazard[port] = (take_valid_reg && take_dest_reg == s_cut_dest[port*BRU_DEST_W+:BRU_DEST_W]) ||
          (mask_valid_reg && mask_dest_reg == s_cut_dest[port*BRU_DEST_W+:BRU_DEST_W]);
    end
  end

  wire [     PORTS-1:0] port_request = s_cut_valid & ~hazard;
  wire [     PORTS-1:0] port_grant;
  wire [BRU_PORT_W-1:0] port_index;
  wire                  port_grant_valid;
  wire                  take = port_grant_valid && advance && !rst;

  bru_rr_arbiter #(
      .COUNT(PORTS)
  ) port_arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (port_request),
      .advance    (take),
      .grant      (port_grant),
      .grant_index(port_index),
      .grant_valid(port_grant_valid)
  );

  assign s_cut_ready = (advance && !rst) ? port_grant : {PORTS{1'b0}};

  reg [BRU_DEST_W-1:0] request_dest;

  always @* begin
    request_dest = {BRU_DEST_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      if (port_grant[port]) begin
        request_dest = s_cut_dest[port*BRU_DEST_W+:BRU_DEST_W];
      end
    end
  end

  // READY STREAMS OF THE DESTINATION
  reg     [     STREAMS-1:0] candidate;
  reg     [BRU_STREAM_W-1:0] take_pointer;
  integer                    stream;
  integer                    dest;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      candidate[stream] = s_stream_ready[stream] && !pending_reg[stream] &&
          s_stream_dest[stream*BRU_DEST_W+:BRU_DEST_W] == take_dest_reg;
    end
  end

  always @* begin
    take_pointer = {BRU_STREAM_W{1'b0}};
    for (dest = 0; dest < DESTS; dest = dest + 1) begin
      if (take_dest_reg == dest[BRU_DEST_W-1:0]) begin
        take_pointer = pointer_reg[dest*BRU_STREAM_W+:BRU_STREAM_W];
      end
    end
  end

  // FIRST READY STREAM PER GROUP
  reg     [        STREAMS-1:0] after_pointer;
  reg     [         GROUPS-1:0] any_after;
  reg     [GROUPS*MEMBER_W-1:0] first_after;
  reg     [         GROUPS-1:0] any_ready;
  reg     [GROUPS*MEMBER_W-1:0] first_ready;
  integer                       group;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      after_pointer[stream] = mask_reg[stream] && stream[BRU_STREAM_W-1:0] > mask_pointer_reg;
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      any_after[group] = |after_pointer[group*GROUP_SIZE+:GROUP_SIZE];
      first_after[group*MEMBER_W+:MEMBER_W] =
          first_member(after_pointer[group*GROUP_SIZE+:GROUP_SIZE]);
      any_ready[group] = |mask_reg[group*GROUP_SIZE+:GROUP_SIZE];
      first_ready[group*MEMBER_W+:MEMBER_W] = first_member(mask_reg[group*GROUP_SIZE+:GROUP_SIZE]);
    end
  end

  // PICK
  // The first ready stream after the pointer, else the first ready stream from zero.
  reg  [     GROUP_W-1:0] pick_group;
  reg  [    MEMBER_W-1:0] pick_member;
  wire                    wrap = !(|group_any_after_reg);
  wire                    found = |group_any_reg;
  wire [BRU_STREAM_W-1:0] pick_stream = {pick_group, pick_member};
  wire                    choose = advance && group_valid_reg && found;

  always @* begin
    pick_group  = {GROUP_W{1'b0}};
    pick_member = {MEMBER_W{1'b0}};
    for (group = GROUPS - 1; group >= 0; group = group - 1) begin
      if (wrap ? group_any_reg[group] : group_any_after_reg[group]) begin
        pick_group = group[GROUP_W-1:0];
        pick_member = wrap ? group_first_reg[group*MEMBER_W+:MEMBER_W] :
            group_first_after_reg[group*MEMBER_W+:MEMBER_W];
      end
    end
  end

  // POINTER AND PENDING UPDATE
  // A refused cut puts its destination's pointer back unless a newer choice has moved it.
  always @* begin
    pointer_next = pointer_reg;
    for (dest = 0; dest < DESTS; dest = dest + 1) begin
      if (s_release_valid && s_release_dest == dest[BRU_DEST_W-1:0] &&
          pointer_reg[dest*BRU_STREAM_W+:BRU_STREAM_W] == s_release_stream) begin
        pointer_next[dest*BRU_STREAM_W+:BRU_STREAM_W] = s_release_pointer;
      end
      if (choose && group_dest_reg == dest[BRU_DEST_W-1:0]) begin
        pointer_next[dest*BRU_STREAM_W+:BRU_STREAM_W] = pick_stream;
      end
    end
  end

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      pending_next[stream] = pending_reg[stream] &&
          !(accept_valid_reg && accept_stream_reg == stream[BRU_STREAM_W-1:0]) &&
          !(s_release_valid && s_release_stream == stream[BRU_STREAM_W-1:0]);
      if (choose && pick_stream == stream[BRU_STREAM_W-1:0]) begin
        pending_next[stream] = 1'b1;
      end
    end
  end

  // CONTROL
  // The pending bit of a taken cut is cleared one cycle late, a cycle of margin for the
  // ingress to show the stream as not ready.
  always @(posedge clk) begin
    if (rst) begin
      take_valid_reg   <= 1'b0;
      mask_valid_reg   <= 1'b0;
      group_valid_reg  <= 1'b0;
      pointer_reg      <= {(DESTS * BRU_STREAM_W) {1'b1}};
      pending_reg      <= {STREAMS{1'b0}};
      accept_valid_reg <= 1'b0;
    end else begin
      if (advance) begin
        take_valid_reg  <= port_grant_valid;
        mask_valid_reg  <= take_valid_reg;
        group_valid_reg <= mask_valid_reg;
      end
      pointer_reg      <= pointer_next;
      pending_reg      <= pending_next;
      accept_valid_reg <= s_accept_valid;
    end
  end

  // DATA
  always @(posedge clk) begin
    if (advance) begin
      take_port_reg         <= port_index;
      take_dest_reg         <= request_dest;
      mask_port_reg         <= take_port_reg;
      mask_dest_reg         <= take_dest_reg;
      mask_reg              <= candidate;
      mask_pointer_reg      <= take_pointer;
      group_port_reg        <= mask_port_reg;
      group_dest_reg        <= mask_dest_reg;
      group_pointer_reg     <= mask_pointer_reg;
      group_any_after_reg   <= any_after;
      group_first_after_reg <= first_after;
      group_any_reg         <= any_ready;
      group_first_reg       <= first_ready;
    end
    accept_stream_reg <= s_accept_stream;
  end

  // OUTPUT SLICE
  wire [CHOICE_W-1:0] choice_data;

  bru_axis_slice #(
      .WIDTH(CHOICE_W)
  ) choice_slice (
      .clk    (clk),
      .rst    (rst),
      .s_valid(group_valid_reg),
      .s_ready(advance),
      .s_data ({group_port_reg, group_dest_reg, found, pick_stream, group_pointer_reg}),
      .m_valid(m_choice_valid),
      .m_ready(m_choice_ready),
      .m_data (choice_data)
  );

  assign {m_choice_port, m_choice_dest, m_choice_found, m_choice_stream, m_choice_pointer} =
      choice_data;

endmodule
