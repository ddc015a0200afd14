// AXI4-Lite, row write, reset and counter assertions for bru_ctrl.
module bru_ctrl_chk #(
    parameter int NUM_DESTS = 32,
    parameter int STAGING_PAGES = 256,
    parameter int STAT_SLOTS = 336,
    parameter int DELTA_W = 16
) (
    input logic                          clk,
    input logic                          rst,
    // AXI4-Lite
    input logic                          s_axil_awvalid,
    input logic                          s_axil_awready,
    input logic                          s_axil_wvalid,
    input logic                          s_axil_wready,
    input logic [                   1:0] s_axil_bresp,
    input logic                          s_axil_bvalid,
    input logic                          s_axil_bready,
    input logic                          s_axil_arvalid,
    input logic                          s_axil_arready,
    input logic [                  31:0] s_axil_rdata,
    input logic [                   1:0] s_axil_rresp,
    input logic                          s_axil_rvalid,
    input logic                          s_axil_rready,
    input logic                          irq,
    // row writes and failover
    input logic                          cfg_stream_we,
    input logic                          cfg_dest_we,
    input logic                          cfg_dest_enable,
    input logic                          cfg_dest_restart,
    // internal state
    input logic [                  63:0] stream_enables,
    input logic [                  63:0] stream_held,
    input logic [             64*17-1:0] stream_charges,
    input logic                          share_sample,
    input logic                          swap_write,
    input logic                          register_write,
    input logic [STAT_SLOTS*DELTA_W-1:0] stat_deltas,
    input logic [STAT_SLOTS*DELTA_W-1:0] stat_increments
);

  localparam int RESPONSE_CYCLES = 16;
  localparam int LINKS = 4;
  localparam int LINK_STREAMS = 16;
  localparam int QUOTA_W = 17;
  localparam longint STAGING_BYTES = STAGING_PAGES * 256;

  // clocked keeps the first edge, which has no past, out of the checks.
  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  // RESET
  reset_quiet :
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("bru_ctrl_chk: a ready, valid or irq output is high in reset");

  row_writes_quiet_after_reset :
  assert property (@(posedge clk) clocked && $past(rst) |-> !cfg_stream_we && !cfg_dest_we)
  else $error("bru_ctrl_chk: row write right after reset");

  // WRITE CHANNEL
  logic write_open;
  logic read_open;
  int   write_age;
  int   read_age;
  logic write_take;
  logic read_take;
  assign write_take = s_axil_awvalid && s_axil_awready;
  assign read_take  = s_axil_arvalid && s_axil_arready;

  always_ff @(posedge clk) begin
    if (rst) begin
      write_open <= 1'b0;
      read_open  <= 1'b0;
      write_age  <= 0;
      read_age   <= 0;
    end else begin
      if (write_take) write_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) write_open <= 1'b0;
      if (read_take) read_open <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) read_open <= 1'b0;
      write_age <= (write_take || (write_open && !s_axil_bvalid)) ? write_age + 1 : 0;
      read_age  <= (read_take || (read_open && !s_axil_rvalid)) ? read_age + 1 : 0;
    end
  end

  address_with_data :
  assert property (@(posedge clk) disable iff (rst) s_axil_awready == s_axil_wready)
  else $error("bru_ctrl_chk: awready and wready differ");

  ready_needs_valids :
  assert property (@(posedge clk) disable iff (rst)
                   s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else $error("bru_ctrl_chk: awready without both valids");

  one_write :
  assert property (@(posedge clk) disable iff (rst) write_open |-> !s_axil_awready)
  else $error("bru_ctrl_chk: second write accepted before the response");

  write_response_owed :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> write_open)
  else $error("bru_ctrl_chk: write response without a request");

  write_response_hold :
  assert property (@(posedge clk) disable iff (rst)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("bru_ctrl_chk: write response dropped or changed before bready");

  write_response_time :
  assert property (@(posedge clk) disable iff (rst) write_age <= RESPONSE_CYCLES)
  else $error("bru_ctrl_chk: write response later than %0d cycles", RESPONSE_CYCLES);

  // READ CHANNEL
  one_read :
  assert property (@(posedge clk) disable iff (rst) read_open |-> !s_axil_arready)
  else $error("bru_ctrl_chk: second read accepted before the response");

  read_ready_needs_valid :
  assert property (@(posedge clk) disable iff (rst) s_axil_arready |-> s_axil_arvalid)
  else $error("bru_ctrl_chk: arready without arvalid");

  read_response_owed :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> read_open)
  else $error("bru_ctrl_chk: read data without a request");

  read_response_hold :
  assert property (@(posedge clk) disable iff (rst)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid &&
                   $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("bru_ctrl_chk: read data dropped or changed before rready");

  read_response_time :
  assert property (@(posedge clk) disable iff (rst) read_age <= RESPONSE_CYCLES)
  else $error("bru_ctrl_chk: read data later than %0d cycles", RESPONSE_CYCLES);

  // ROW WRITES
  stream_row_pulse :
  assert property (@(posedge clk) disable iff (rst) cfg_stream_we |=> !cfg_stream_we)
  else $error("bru_ctrl_chk: cfg_stream_we longer than one cycle");

  dest_row_pulse :
  assert property (@(posedge clk) disable iff (rst) cfg_dest_we |=> !cfg_dest_we)
  else $error("bru_ctrl_chk: cfg_dest_we longer than one cycle");

  restart_row_enabled :
  assert property (@(posedge clk) disable iff (rst) cfg_dest_we && cfg_dest_restart |->
      cfg_dest_enable)
  else $error("bru_ctrl_chk: restart row write without ENABLE");

  // SHADOW WRITERS
  one_shadow_writer :
  assert property (@(posedge clk) disable iff (rst) !(swap_write && register_write))
  else $error("bru_ctrl_chk: failover swap and register write hit the shadow together");

  // A failover swap is written to the units in the next cycle.
  swap_broadcast :
  assert property (@(posedge clk) disable iff (rst) swap_write |=> cfg_dest_we)
  else $error("bru_ctrl_chk: failover swap without its row write");

  // STAGING RULE
  // Over the streams of a link that are enabled or hold staged words, the charges plus 512
  // never pass the staging size.
  logic   sums_fit;
  longint link_sum;
  int     stream;
  always_comb begin
    sums_fit = 1'b1;
    for (int link = 0; link < LINKS; link++) begin
      link_sum = 0;
      for (int member = 0; member < LINK_STREAMS; member++) begin
        stream = link * LINK_STREAMS + member;
        if (stream_enables[stream] || stream_held[stream]) begin
          link_sum += longint'(stream_charges[stream*QUOTA_W+:QUOTA_W]) + 512;
        end
      end
      if (link_sum > STAGING_BYTES) sums_fit = 1'b0;
    end
  end

  staging_sums :
  assert property (@(posedge clk) disable iff (rst) sums_fit)
  else $error("bru_ctrl_chk: the charged streams of a link pass the staging size");

  // A beat taken by the ingress in the cycle of a stream row write shows as held two cycles
  // later, so the held flags must not be sampled for a commit before then.
  share_after_row :
  assert property (@(posedge clk) disable iff (rst) cfg_stream_we |-> !share_sample ##1
                   !share_sample)
  else $error("bru_ctrl_chk: held flags sampled within two cycles of a stream row write");

  // COUNTER ACCUMULATORS
  // A flop accumulator that wrapped before its flush would lose counts.
  logic accumulators_fit;
  always_comb begin
    accumulators_fit = 1'b1;
    for (int slot = 0; slot < STAT_SLOTS; slot++) begin
      if (longint'(stat_deltas[slot*DELTA_W+:DELTA_W]) +
          longint'(stat_increments[slot*DELTA_W+:DELTA_W]) >= (longint'(1) << DELTA_W)) begin
        accumulators_fit = 1'b0;
      end
    end
  end

  accumulator_overflow :
  assert property (@(posedge clk) disable iff (rst) accumulators_fit)
  else $error("bru_ctrl_chk: a counter accumulator overflowed before its flush");

endmodule
