// Two-stage one's-complement sum of the big-endian 16-bit words of one input word.
module bru_csum_add #(
    parameter WORDS = 16
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 s_valid,
    input  wire [8*2*WORDS-1:0] s_data,
    output wire                 m_valid,
    output wire [         15:0] m_sum
);

  // The module sums one input word. A caller that sums a frame over many input words adds each
  // m_sum to its own 16-bit accumulator with an end-around carry. The result is zero only when
  // every input word is zero; any other multiple of 0xFFFF gives 0xFFFF.

  // PARAMETERS
  // Each stage is a chain of end-around-carry 3:2 compressors and one 16-bit end-around-carry
  // add. GROUP_WORDS words per first-stage group keep either chain at six compressors for up to
  // 64 words.
  localparam BYTE_W = 8;
  localparam SUM_W = 16;
  localparam GROUP_WORDS = 8;
  localparam GROUPS = (WORDS + GROUP_WORDS - 1) / GROUP_WORDS;
  localparam LAST_OPERANDS = (GROUPS > 1) ? GROUPS : 2;

  // END-AROUND-CARRY ADD
  // Both a + b and a + b + 1 are formed and the carry out of a + b picks one, so the carry
  // folds back without a second add in series.
  function [SUM_W-1:0] ones_add;
    input [SUM_W-1:0] left;
    input [SUM_W-1:0] right;
    reg [  SUM_W:0] plain;
    reg [SUM_W-1:0] plus_one;
    begin
      plain = {1'b0, left} + {1'b0, right};
      plus_one = left + right + {{(SUM_W - 1) {1'b0}}, 1'b1};
      ones_add = plain[SUM_W] ? plus_one : plain[SUM_W-1:0];
    end
  endfunction

  // END-AROUND-CARRY 3:2 COMPRESSOR
  function [2*SUM_W-1:0] compress;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    input [SUM_W-1:0] third;
    reg [SUM_W-1:0] majority;
    begin
      majority = (first & second) | (first & third) | (second & third);
      compress = {majority[SUM_W-2:0], majority[SUM_W-1], first ^ second ^ third};
    end
  endfunction

  // WORD ORDER
  // Word j is byte 2j followed by byte 2j + 1, with byte 0 in bits 7:0.
  wire [SUM_W*GROUPS*GROUP_WORDS-1:0] words;

  genvar word;
  generate
    for (word = 0; word < GROUPS * GROUP_WORDS; word = word + 1) begin : swap
      if (word < WORDS) begin : present
        assign words[word*SUM_W+:SUM_W] = {
          s_data[2*word*BYTE_W+:BYTE_W], s_data[(2*word+1)*BYTE_W+:BYTE_W]
        };
      end else begin : padding
        assign words[word*SUM_W+:SUM_W] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  // FIRST STAGE
  wire [SUM_W*GROUPS-1:0] group_sum;

  genvar group;
  genvar step;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : group_chain
      for (step = 0; step < GROUP_WORDS - 1; step = step + 1) begin : link
        wire [SUM_W-1:0] partial_sum;
        wire [SUM_W-1:0] partial_carry;
        if (step == 0) begin : start
          assign partial_sum   = words[group*GROUP_WORDS*SUM_W+:SUM_W];
          assign partial_carry = words[(group*GROUP_WORDS+1)*SUM_W+:SUM_W];
        end else begin : compressor
          assign {partial_carry, partial_sum} = compress(
              link[step-1].partial_sum,
              link[step-1].partial_carry,
              words[(group*GROUP_WORDS+step+1)*SUM_W+:SUM_W]
          );
        end
      end
      assign group_sum[group*SUM_W+:SUM_W] = ones_add(
          link[GROUP_WORDS-2].partial_sum, link[GROUP_WORDS-2].partial_carry
      );
    end
  endgenerate

  reg                    first_valid_reg;
  reg [SUM_W*GROUPS-1:0] group_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      first_valid_reg <= 1'b0;
    end else begin
      first_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      group_sum_reg <= group_sum;
    end
  end

  // SECOND STAGE
  wire [SUM_W*LAST_OPERANDS-1:0] last_operands;

  generate
    if (GROUPS > 1) begin : several_groups
      assign last_operands = group_sum_reg;
    end else begin : one_group
      assign last_operands = {{SUM_W{1'b0}}, group_sum_reg};
    end
    for (step = 0; step < LAST_OPERANDS - 1; step = step + 1) begin : last_link
      wire [SUM_W-1:0] partial_sum;
      wire [SUM_W-1:0] partial_carry;
      if (step == 0) begin : start
        assign partial_sum   = last_operands[0+:SUM_W];
        assign partial_carry = last_operands[SUM_W+:SUM_W];
      end else begin : compressor
        assign {partial_carry, partial_sum} = compress(
            last_link[step-1].partial_sum,
            last_link[step-1].partial_carry,
            last_operands[(step+1)*SUM_W+:SUM_W]
        );
      end
    end
  endgenerate

  reg             m_valid_reg;
  reg [SUM_W-1:0] m_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= first_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (first_valid_reg) begin
      m_sum_reg <= ones_add(last_link[LAST_OPERANDS-2].partial_sum,
                            last_link[LAST_OPERANDS-2].partial_carry);
    end
  end

  assign m_valid = m_valid_reg;
  assign m_sum   = m_sum_reg;

endmodule
