// Slot and sequence number reservation for chosen cuts, and the cut issued to the ingress link.
module bru_splicer_reserve (
    clk,
    rst,
    s_choice_valid,
    s_choice_ready,
    s_choice_port,
    s_choice_dest,
    s_choice_found,
    s_choice_stream,
    s_choice_pointer,
    m_alloc_valid,
    m_alloc_ready,
    m_alloc_dest,
    s_alloc_rsp_valid,
    s_alloc_rsp_ok,
    s_alloc_rsp_slot,
    m_alloc_cancel_valid,
    m_alloc_cancel_slot,
    m_reserve_valid,
    m_reserve_ready,
    m_reserve_dest,
    s_reserve_rsp_valid,
    s_reserve_rsp_ok,
    s_reserve_rsp_seq,
    s_reserve_rsp_epoch,
    s_reserve_rsp_pos,
    m_link_cut_valid,
    m_link_cut_ready,
    m_link_cut_stream,
    s_issue_room,
    m_issue_valid,
    m_issue_port,
    m_issue_dest,
    m_issue_stream,
    m_issue_slot,
    m_issue_seq,
    m_issue_epoch,
    m_issue_pos,
    m_refuse_valid,
    m_refuse_port,
    m_refuse_dest,
    s_refuse_grant,
    m_release_valid,
    m_release_dest,
    m_release_stream,
    m_release_pointer,
    m_accept_valid,
    m_accept_stream
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINKS = 4;
  localparam LINK_W = 2;
  localparam TDEST_W = 4;
  localparam CREDITS = 4;  // cuts between the slot request and the ingress cut
  localparam CREDIT_W = 3;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_TWO = 2;
  localparam [CREDIT_W-1:0] CREDIT_FULL = CREDITS;
  localparam CONTEXT_W = BRU_PORT_W + BRU_DEST_W + 2 * BRU_STREAM_W;
  localparam ALLOC_RESPONSE_W = 1 + BRU_SLOT_W;
  localparam RESERVE_CONTEXT_W = CONTEXT_W + BRU_SLOT_W;
  localparam RESERVE_RESPONSE_W = 1 + BRU_SEQ_W + BRU_EPOCH_W + BRU_POS_W;

  input wire clk;
  input wire rst;
  input wire s_choice_valid;
  output wire s_choice_ready;
  input wire [BRU_PORT_W-1:0] s_choice_port;
  input wire [BRU_DEST_W-1:0] s_choice_dest;
  input wire s_choice_found;
  input wire [BRU_STREAM_W-1:0] s_choice_stream;
  input wire [BRU_STREAM_W-1:0] s_choice_pointer;
  output wire m_alloc_valid;
  input wire m_alloc_ready;
  output wire [BRU_DEST_W-1:0] m_alloc_dest;
  input wire s_alloc_rsp_valid;
  input wire s_alloc_rsp_ok;
  input wire [BRU_SLOT_W-1:0] s_alloc_rsp_slot;
  output wire m_alloc_cancel_valid;
  output wire [BRU_SLOT_W-1:0] m_alloc_cancel_slot;
  output wire m_reserve_valid;
  input wire m_reserve_ready;
  output wire [BRU_DEST_W-1:0] m_reserve_dest;
  input wire s_reserve_rsp_valid;
  input wire s_reserve_rsp_ok;
  input wire [BRU_SEQ_W-1:0] s_reserve_rsp_seq;
  input wire [BRU_EPOCH_W-1:0] s_reserve_rsp_epoch;
  input wire [BRU_POS_W-1:0] s_reserve_rsp_pos;
  output wire [LINKS-1:0] m_link_cut_valid;
  input wire [LINKS-1:0] m_link_cut_ready;
  output wire [TDEST_W-1:0] m_link_cut_stream;
  input wire s_issue_room;
  output wire m_issue_valid;
  output wire [BRU_PORT_W-1:0] m_issue_port;
  output wire [BRU_DEST_W-1:0] m_issue_dest;
  output wire [BRU_STREAM_W-1:0] m_issue_stream;
  output wire [BRU_SLOT_W-1:0] m_issue_slot;
  output wire [BRU_SEQ_W-1:0] m_issue_seq;
  output wire [BRU_EPOCH_W-1:0] m_issue_epoch;
  output wire [BRU_POS_W-1:0] m_issue_pos;
  output wire m_refuse_valid;
  output wire [BRU_PORT_W-1:0] m_refuse_port;
  output wire [BRU_DEST_W-1:0] m_refuse_dest;
  input wire s_refuse_grant;
  output wire m_release_valid;
  output wire [BRU_DEST_W-1:0] m_release_dest;
  output wire [BRU_STREAM_W-1:0] m_release_stream;
  output wire [BRU_STREAM_W-1:0] m_release_pointer;
  output wire m_accept_valid;
  output wire [BRU_STREAM_W-1:0] m_accept_stream;

  // CREDITS
  // Every queue below holds at most CREDITS entries, so the response pulses always find room.
  reg  [CREDIT_W-1:0] credit_used_reg;
  reg  [CREDIT_W-1:0] credit_used_next;
  wire                credit_free = credit_used_reg != CREDIT_FULL;

  wire                alloc_fire;
  wire                alloc_refuse_fire;
  wire                reserve_refuse_fire;
  wire                cut_fire;
  wire                none_fire;

  // SLOT REQUEST
  assign m_alloc_valid  = s_choice_valid && s_choice_found && credit_free && !rst;
  assign m_alloc_dest   = s_choice_dest;
  assign alloc_fire     = m_alloc_valid && m_alloc_ready;
  assign s_choice_ready = alloc_fire || none_fire;

  wire                        alloc_context_valid;
  wire [       CONTEXT_W-1:0] alloc_context;
  wire                        alloc_response_valid;
  wire [ALLOC_RESPONSE_W-1:0] alloc_response;
  wire                        alloc_pop;

  // Room is guaranteed by the credits; the bound checker watches these.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        alloc_context_room;
  wire                        alloc_response_room;
  wire                        reserve_context_room;
  wire                        reserve_response_room;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CREDITS)
  ) alloc_context_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(alloc_fire),
      .s_ready(alloc_context_room),
      .s_data ({s_choice_port, s_choice_dest, s_choice_stream, s_choice_pointer}),
      .m_valid(alloc_context_valid),
      .m_ready(alloc_pop),
      .m_data (alloc_context),
      // Occupancy follows from the credits.
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bru_fifo #(
      .WIDTH(ALLOC_RESPONSE_W),
      .DEPTH(CREDITS)
  ) alloc_response_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_alloc_rsp_valid),
      .s_ready(alloc_response_room),
      .s_data ({s_alloc_rsp_ok, s_alloc_rsp_slot}),
      .m_valid(alloc_response_valid),
      .m_ready(alloc_pop),
      .m_data (alloc_response),
      // Occupancy follows from the credits.
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // SEQUENCE REQUEST
  wire [  BRU_PORT_W-1:0] alloc_port;
  wire [  BRU_DEST_W-1:0] alloc_dest;
  wire [BRU_STREAM_W-1:0] alloc_stream;
  wire [BRU_STREAM_W-1:0] alloc_pointer;
  wire                    alloc_ok;
  wire [  BRU_SLOT_W-1:0] alloc_slot;

  assign {alloc_port, alloc_dest, alloc_stream, alloc_pointer} = alloc_context;
  assign {alloc_ok, alloc_slot} = alloc_response;

  wire alloc_head = alloc_context_valid && alloc_response_valid;
  wire reserve_fire;

  assign m_reserve_valid = alloc_head && alloc_ok && !rst;
  assign m_reserve_dest = alloc_dest;
  assign reserve_fire = m_reserve_valid && m_reserve_ready;
  assign alloc_pop = reserve_fire || alloc_refuse_fire;

  wire                          reserve_context_valid;
  wire [ RESERVE_CONTEXT_W-1:0] reserve_context;
  wire                          reserve_response_valid;
  wire [RESERVE_RESPONSE_W-1:0] reserve_response;
  wire                          reserve_pop;

  bru_fifo #(
      .WIDTH(RESERVE_CONTEXT_W),
      .DEPTH(CREDITS)
  ) reserve_context_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(reserve_fire),
      .s_ready(reserve_context_room),
      .s_data ({alloc_context, alloc_slot}),
      .m_valid(reserve_context_valid),
      .m_ready(reserve_pop),
      .m_data (reserve_context),
      // Occupancy follows from the credits.
      /* verilator lint_off PINCONNECTEMPTY */
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  bru_fifo #(
      .WIDTH(RESERVE_RESPONSE_W),
      .DEPTH(CREDITS)
  ) reserve_response_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(s_reserve_rsp_valid),
      .s_ready(reserve_response_room),
      .s_data({s_reserve_rsp_ok, s_reserve_rsp_seq, s_reserve_rsp_epoch, s_reserve_rsp_pos}),
      .m_valid(reserve_response_valid),
      .m_ready(reserve_pop),
      .m_data(reserve_response),
      // Occupancy follows from the credits.
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // INGRESS CUT
  wire [  BRU_PORT_W-1:0] cut_port;
  wire [  BRU_DEST_W-1:0] cut_dest;
  wire [BRU_STREAM_W-1:0] cut_stream;
  wire [BRU_STREAM_W-1:0] cut_pointer;
  wire [  BRU_SLOT_W-1:0] cut_slot;
  wire                    cut_ok;
  wire [   BRU_SEQ_W-1:0] cut_seq;
  wire [ BRU_EPOCH_W-1:0] cut_epoch;
  wire [   BRU_POS_W-1:0] cut_pos;

  assign {cut_port, cut_dest, cut_stream, cut_pointer, cut_slot} = reserve_context;
  assign {cut_ok, cut_seq, cut_epoch, cut_pos} = reserve_response;

  // Each ingress reads m_link_cut_stream through its own register, a cycle late, so the
  // port keeps a light load. A head is therefore offered from its second cycle on the port.
  reg head_shown_reg;

  always @(posedge clk) begin
    if (rst) begin
      head_shown_reg <= 1'b0;
    end else begin
      head_shown_reg <= reserve_context_valid && !reserve_pop;
    end
  end

  wire              cut_head = reserve_context_valid && reserve_response_valid;
  wire [LINK_W-1:0] cut_link = cut_stream[BRU_STREAM_W-1:TDEST_W];
  wire              cut_offer = cut_head && cut_ok && s_issue_room && head_shown_reg && !rst;

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : link_cut
      assign m_link_cut_valid[link] = cut_offer && cut_link == link;
    end
  endgenerate

  assign m_link_cut_stream = cut_stream[TDEST_W-1:0];
  assign cut_fire = |(m_link_cut_valid & m_link_cut_ready);
  assign reserve_pop = cut_fire || reserve_refuse_fire;

  assign m_issue_valid = cut_fire;
  assign m_issue_port = cut_port;
  assign m_issue_dest = cut_dest;
  assign m_issue_stream = cut_stream;
  assign m_issue_slot = cut_slot;
  assign m_issue_seq = cut_seq;
  assign m_issue_epoch = cut_epoch;
  assign m_issue_pos = cut_pos;

  assign m_accept_valid = cut_fire;
  assign m_accept_stream = cut_stream;

  // REFUSALS
  // Refusals after a reservation go first; they hold credits that the later ones wait for.
  wire reserve_refuse_request = cut_head && !cut_ok;
  wire alloc_refuse_request = alloc_head && !alloc_ok;
  wire none_request = s_choice_valid && !s_choice_found;

  assign m_refuse_valid = (reserve_refuse_request || alloc_refuse_request || none_request) && !rst;
  assign m_refuse_port = reserve_refuse_request ? cut_port :
      alloc_refuse_request ? alloc_port : s_choice_port;
  assign m_refuse_dest = reserve_refuse_request ? cut_dest :
      alloc_refuse_request ? alloc_dest : s_choice_dest;

  assign reserve_refuse_fire = s_refuse_grant && reserve_refuse_request;
  assign alloc_refuse_fire = s_refuse_grant && alloc_refuse_request && !reserve_refuse_request;
  assign none_fire = s_refuse_grant && none_request && !reserve_refuse_request &&
      !alloc_refuse_request;

  assign m_release_valid = reserve_refuse_fire || alloc_refuse_fire;
  assign m_release_dest = reserve_refuse_request ? cut_dest : alloc_dest;
  assign m_release_stream = reserve_refuse_request ? cut_stream : alloc_stream;
  assign m_release_pointer = reserve_refuse_request ? cut_pointer : alloc_pointer;

  // SLOT RETURN
  reg                  cancel_valid_reg;
  reg [BRU_SLOT_W-1:0] cancel_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      cancel_valid_reg <= 1'b0;
    end else begin
      cancel_valid_reg <= reserve_refuse_fire;
    end
  end

  always @(posedge clk) begin
    cancel_slot_reg <= cut_slot;
  end

  assign m_alloc_cancel_valid = cancel_valid_reg && !rst;
  assign m_alloc_cancel_slot  = cancel_slot_reg;

  // CREDIT COUNT
  wire [1:0] credit_return_count = {1'b0, cut_fire || reserve_refuse_fire} +
      {1'b0, alloc_refuse_fire};

  always @* begin
    credit_used_next = credit_used_reg;
    if (alloc_fire) begin
      credit_used_next = credit_used_next + CREDIT_ONE;
    end
    case (credit_return_count)
      2'd1: credit_used_next = credit_used_next - CREDIT_ONE;
      2'd2: credit_used_next = credit_used_next - CREDIT_TWO;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      credit_used_reg <= {CREDIT_W{1'b0}};
    end else begin
      credit_used_reg <= credit_used_next;
    end
  end

endmodule
