// One-grant and bounded-wait proof harness for bru_rr_arbiter.
module bru_rr_arbiter_formal #(
    parameter COUNT = 4
) (
    input logic             clk,
    input logic             rst,
    input logic [COUNT-1:0] request,
    input logic             advance
);

  localparam INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1;
  localparam WAIT_W = $clog2(COUNT + 1);
  localparam [WAIT_W-1:0] WAIT_LIMIT = COUNT;

  logic [  COUNT-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;

  bru_rr_arbiter #(
      .COUNT(COUNT)
  ) arbiter (
      .clk        (clk),
      .rst        (rst),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // RESET AT START
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  wire taken = advance && grant_valid;

  // GRANT SHAPE
  always_comb begin
    if (started && !rst) begin
      grant_one_hot : assert ((grant & (grant - 1'b1)) == '0);
      grant_requested : assert ((grant & ~request) == '0);
      grant_when_requested :
      assert (grant_valid == (grant != '0) && grant_valid == (request != '0));
      grant_index_match : assert (!grant_valid || grant[grant_index]);
    end
  end

  // BOUNDED WAIT
  // waiting counts the grants taken by others while a request stays high. The pointer moves
  // past every taken grant, so at most COUNT - 1 others go first. The request may drop at any
  // time, which only restarts the count.
  genvar requester;
  generate
    for (requester = 0; requester < COUNT; requester = requester + 1) begin : wait_count
      logic [WAIT_W-1:0] waiting;
      wire served = taken && grant[requester];

      always_ff @(posedge clk) begin
        if (rst || served || !request[requester]) begin
          waiting <= '0;
        end else if (taken) begin
          waiting <= waiting + 1'b1;
        end
      end

      always_comb begin
        if (started && !rst) begin
          wait_bound : assert (waiting < WAIT_LIMIT);
        end
      end
    end
  endgenerate

endmodule
