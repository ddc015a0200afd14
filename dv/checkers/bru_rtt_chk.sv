// Timeout bound and clear assertions for bru_rtt.
module bru_rtt_chk #(
    parameter int NUM_DESTS = 32
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    s_session_valid,
    input logic [             4:0] s_session_dest,
    input logic [NUM_DESTS*16-1:0] m_dest_rto,
    input logic [   NUM_DESTS-1:0] m_dest_srtt_valid,
    input logic [NUM_DESTS*16-1:0] rto_min,
    input logic [NUM_DESTS*16-1:0] rto_max
);

  for (genvar d = 0; d < NUM_DESTS; d++) begin : dest
    logic [15:0] rto;
    logic [15:0] minimum;
    logic [15:0] maximum;
    assign rto = m_dest_rto[d*16+:16];
    assign minimum = rto_min[d*16+:16];
    assign maximum = rto_max[d*16+:16];

    // The clamp is registered, so it uses the bounds of the cycle before.
    logic [15:0] minimum_before;
    logic [15:0] maximum_before;
    logic settled = 1'b0;
    always_ff @(posedge clk) begin
      minimum_before <= minimum;
      maximum_before <= maximum;
      settled <= !rst;
    end

    rto_within_bounds :
    assert property (@(posedge clk) disable iff (rst)
        settled && minimum_before <= maximum_before |-> rto <= maximum_before &&
        (rto >= minimum_before || rto == maximum_before))
    else
      $error(
          "bru_rtt_chk: destination %0d RTO %0d outside [%0d, %0d]",
          d,
          rto,
          minimum_before,
          maximum_before
      );

    session_clears :
    assert property (@(posedge clk) disable iff (rst)
        s_session_valid && s_session_dest == 5'(d) |=> !m_dest_srtt_valid[d])
    else $error("bru_rtt_chk: destination %0d kept its estimate over a session start", d);
  end

endmodule
