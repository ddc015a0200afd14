// Tracked-word and occupancy proof harness for bru_fifo.
module bru_fifo_formal #(
    parameter WIDTH = 4,
    parameter DEPTH = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             track_pick
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  logic               s_ready;
  logic               m_valid;
  logic [  WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  bru_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // RESET AT START
  logic started = 1'b0;
  logic past_rst = 1'b1;
  always_ff @(posedge clk) begin
    started  <= 1'b1;
    past_rst <= rst;
  end

  always_comb begin
    if (!started) assume (rst);
  end

  wire                push = s_valid && s_ready;
  wire                pop = m_valid && m_ready;

  // OCCUPANCY
  logic [COUNT_W-1:0] count_last;
  logic               push_last;
  logic               pop_last;
  always_ff @(posedge clk) begin
    count_last <= count;
    push_last  <= push;
    pop_last   <= pop;
  end

  always_comb begin
    if (started && !rst) begin
      count_range : assert (count <= COUNT_FULL);
      valid_is_filled : assert (m_valid == (count != 0));
      ready_not_full : assert (!s_ready || count != COUNT_FULL);
      if (!past_rst) begin
        ready_when_room : assert (s_ready || count == COUNT_FULL);
        count_step :
        assert (count == count_last + (push_last ? COUNT_ONE : 0) - (pop_last ? COUNT_ONE : 0));
      end
    end
  end

  // TRACKED WORD
  // One pushed word, picked freely, is followed to its pop. ahead counts the words in front
  // of it, so it must leave at exactly that pop and with its own data, which rules out a lost,
  // duplicated or reordered word.
  logic               tracked;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] tracked_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked <= 1'b0;
    end else if (!tracked) begin
      if (push && track_pick) begin
        tracked      <= 1'b1;
        tracked_data <= s_data;
        ahead        <= count - (pop ? COUNT_ONE : 0);
      end
    end else if (pop) begin
      if (ahead == 0) begin
        tracked <= 1'b0;
      end else begin
        ahead <= ahead - COUNT_ONE;
      end
    end
  end

  always_comb begin
    if (started && !rst && tracked) begin
      tracked_inside : assert (ahead < count);
      if (ahead == 0) begin
        tracked_at_head : assert (m_valid && m_data == tracked_data);
      end
    end
  end

  // RAM FIFO INVARIANTS
  // Induction needs the place of the tracked word in the prefetch queue, the read in flight
  // or the RAM, and the pointer and count relations that keep that place valid.
  generate
    if (DEPTH > 16) begin : ram_invariants
      localparam ADDRESS_W = $clog2(DEPTH);
      localparam [ADDRESS_W:0] DEPTH_WIDE = DEPTH;

      wire [COUNT_W-1:0] ram_count = fifo.ram_storage.ram_count_reg;
      wire [1:0] queue_count = fifo.ram_storage.queue_count_reg;
      wire pending = fifo.ram_storage.read_pending_reg;
      wire [ADDRESS_W-1:0] read_pointer = fifo.ram_storage.read_pointer_reg;
      wire [ADDRESS_W-1:0] write_pointer = fifo.ram_storage.write_pointer_reg;
      wire [COUNT_W-1:0] queued = {{(COUNT_W - 2) {1'b0}}, queue_count};
      wire [COUNT_W-1:0] in_flight = {{(COUNT_W - 1) {1'b0}}, pending};
      wire [ADDRESS_W:0] write_sum = {1'b0, read_pointer} + ram_count;
      wire [ADDRESS_W:0] write_wrapped = (write_sum >= DEPTH_WIDE) ? write_sum - DEPTH_WIDE : write_sum;
      wire [COUNT_W-1:0] in_ram = ahead - queued - in_flight;
      wire [ADDRESS_W:0] place_sum = {1'b0, read_pointer} + in_ram;
      wire [ADDRESS_W:0] place_wrapped = (place_sum >= DEPTH_WIDE) ? place_sum - DEPTH_WIDE : place_sum;
      wire [ADDRESS_W-1:0] place = place_wrapped[ADDRESS_W-1:0];

      always_comb begin
        if (started && !rst) begin
          ram_count_range : assert (ram_count <= COUNT_FULL);
          count_split : assert ({1'b0, count} == {1'b0, ram_count} + queued + in_flight);
          queue_bound : assert (queue_count + pending <= 2'd3);
          pointer_range : assert (read_pointer < DEPTH && write_pointer < DEPTH);
          write_pointer_place : assert ({1'b0, write_pointer} == write_wrapped);
          if (tracked) begin
            if (ahead < queued) begin
              if (ahead == 0) queue_head : assert (fifo.ram_storage.head_data_reg == tracked_data);
              if (ahead == 1)
                queue_second : assert (fifo.ram_storage.second_data_reg == tracked_data);
              if (ahead == 2)
                queue_third : assert (fifo.ram_storage.third_data_reg == tracked_data);
            end else if (pending && ahead == queued) begin
              read_in_flight : assert (fifo.ram_storage.ram.read_data_reg == tracked_data);
            end else begin
              in_ram_range : assert (in_ram < ram_count);
              in_ram_data : assert (fifo.ram_storage.ram.memory[place] == tracked_data);
            end
          end
        end
      end
    end
  endgenerate

endmodule
