// Grant shape and bounded-wait assertions for bru_rr_arbiter.
module bru_rr_arbiter_chk #(
    parameter int COUNT = 4
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic [                            COUNT-1:0] request,
    input logic                                         advance,
    input logic [                            COUNT-1:0] grant,
    input logic [((COUNT > 1) ? $clog2(COUNT) : 1)-1:0] grant_index,
    input logic                                         grant_valid
);

  logic taken;
  assign taken = advance && grant_valid;

  // GRANT SHAPE
  grant_one_hot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant))
  else $error("bru_rr_arbiter_chk: more than one grant: %b", grant);

  grant_requested :
  assert property (@(posedge clk) disable iff (rst) (grant & ~request) == '0)
  else $error("bru_rr_arbiter_chk: grant %b without its request %b", grant, request);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (rst)
      grant_valid == (grant != '0) && grant_valid == (request != '0))
  else
    $error("bru_rr_arbiter_chk: grant_valid %b, grant %b, request %b", grant_valid, grant, request);

  grant_index_match :
  assert property (@(posedge clk) disable iff (rst) grant_valid |-> grant[grant_index])
  else $error("bru_rr_arbiter_chk: grant_index %0d does not match grant %b", grant_index, grant);

  // BOUNDED WAIT
  // waiting counts the grants taken by others while a request stays high; at most COUNT - 1
  // others may go first.
  for (genvar requester = 0; requester < COUNT; requester++) begin : wait_count
    int unsigned waiting;

    always_ff @(posedge clk) begin
      if (rst || !request[requester] || (taken && grant[requester])) begin
        waiting <= 0;
      end else if (taken) begin
        waiting <= waiting + 1;
      end
    end

    wait_bound :
    assert property (@(posedge clk) disable iff (rst) waiting < COUNT)
    else $error("bru_rr_arbiter_chk: request %0d passed over %0d times", requester, waiting);
  end

endmodule
