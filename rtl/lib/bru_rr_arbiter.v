// Round-robin arbiter with a combinational grant and a registered pointer.
module bru_rr_arbiter #(
    parameter COUNT = 4
) (
    input  wire                                         clk,
    input  wire                                         rst,
    input  wire [                            COUNT-1:0] request,
    input  wire                                         advance,
    output wire [                            COUNT-1:0] grant,
    output wire [((COUNT > 1) ? $clog2(COUNT) : 1)-1:0] grant_index,
    output wire                                         grant_valid
);

  // PARAMETERS
  // The search is two levels of eight: the first request inside each group of eight, then the
  // first group with a request, with the masked and unmasked searches side by side. For
  // COUNT = 64 the path from request to grant_index is shallower than a 32-bit add and fits
  // one 533 MHz stage with no register in front. A caller that puts more than a small mux
  // behind the grant registers it.
  localparam INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1;
  localparam GROUP_SIZE = 8;
  localparam GROUPS = (COUNT + GROUP_SIZE - 1) / GROUP_SIZE;

  // FIRST REQUEST, TWO LEVELS
  function [COUNT-1:0] first_request;
    input [COUNT-1:0] vector;
    reg [GROUPS-1:0] group_any;
    reg [GROUPS-1:0] group_first;
    reg [COUNT-1:0] member_first;
    reg below;
    integer group;
    integer member;
    integer slot;
    begin
      first_request = {COUNT{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_any[group] = 1'b0;
        below = 1'b0;
        for (member = 0; member < GROUP_SIZE; member = member + 1) begin
          slot = group * GROUP_SIZE + member;
          if (slot < COUNT) begin
            member_first[slot] = vector[slot] && !below;
            below = below || vector[slot];
            group_any[group] = group_any[group] || vector[slot];
          end
        end
      end
      below = 1'b0;
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_first[group] = group_any[group] && !below;
        below = below || group_any[group];
      end
      for (group = 0; group < GROUPS; group = group + 1) begin
        for (member = 0; member < GROUP_SIZE; member = member + 1) begin
          slot = group * GROUP_SIZE + member;
          if (slot < COUNT) begin
            first_request[slot] = group_first[group] && member_first[slot];
          end
        end
      end
    end
  endfunction

  // GRANT
  // pointer_mask_reg marks the requesters at or after the round-robin pointer.
  reg     [  COUNT-1:0] pointer_mask_reg;
  wire    [  COUNT-1:0] masked_request = request & pointer_mask_reg;
  wire    [  COUNT-1:0] masked_first = first_request(masked_request);
  wire    [  COUNT-1:0] plain_first = first_request(request);
  wire    [  COUNT-1:0] grant_select = (|masked_request) ? masked_first : plain_first;
  reg     [INDEX_W-1:0] grant_index_value;
  integer               position;

  always @* begin
    grant_index_value = {INDEX_W{1'b0}};
    for (position = 0; position < COUNT; position = position + 1) begin
      if (grant_select[position]) begin
        grant_index_value = grant_index_value | position[INDEX_W-1:0];
      end
    end
  end

  // POINTER
  wire [COUNT-1:0] pointer_mask_next;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < COUNT; bit_index = bit_index + 1) begin : next_mask
      if (bit_index == 0) begin : first_bit
        assign pointer_mask_next[bit_index] = 1'b0;
      end else begin : later_bit
        localparam [INDEX_W-1:0] POSITION = bit_index;
        assign pointer_mask_next[bit_index] = POSITION > grant_index_value;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pointer_mask_reg <= {COUNT{1'b1}};
    end else if (advance && grant_valid) begin
      pointer_mask_reg <= pointer_mask_next;
    end
  end

  assign grant       = grant_select;
  assign grant_index = grant_index_value;
  assign grant_valid = |request;

endmodule
