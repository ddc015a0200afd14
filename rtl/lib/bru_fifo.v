// Synchronous first-word fall-through FIFO with an occupancy count.
module bru_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  // PARAMETERS
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_DEPTH_MAX = 16;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam [ADDRESS_W-1:0] ADDRESS_ONE = 1;
  localparam [ADDRESS_W-1:0] ADDRESS_ZERO = 0;
  localparam LAST = DEPTH - 1;
  localparam [ADDRESS_W-1:0] ADDRESS_LAST = LAST[ADDRESS_W-1:0];

  // OCCUPANCY
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                s_ready_reg;

  wire               push = s_valid && s_ready_reg;
  wire               pop = m_valid && m_ready;

  always @* begin
    case ({
      push, pop
    })
      2'b10:   count_next = count_reg + COUNT_ONE;
      2'b01:   count_next = count_reg - COUNT_ONE;
      default: count_next = count_reg;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg   <= COUNT_ZERO;
      s_ready_reg <= 1'b0;
    end else begin
      count_reg   <= count_next;
      s_ready_reg <= count_next != COUNT_FULL;
    end
  end

  assign s_ready = s_ready_reg;
  assign count   = count_reg;

  generate
    if (DEPTH <= FLOP_DEPTH_MAX) begin : flop_storage

      // FLOP STORAGE
      reg [WIDTH-1:0] storage[0:DEPTH-1];
      reg [ADDRESS_W-1:0] write_pointer_reg;
      reg [ADDRESS_W-1:0] read_pointer_reg;

      always @(posedge clk) begin
        if (push) begin
          storage[write_pointer_reg] <= s_data;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          write_pointer_reg <= ADDRESS_ZERO;
          read_pointer_reg  <= ADDRESS_ZERO;
        end else begin
          if (push) begin
            write_pointer_reg <= (write_pointer_reg == ADDRESS_LAST) ? ADDRESS_ZERO :
                write_pointer_reg + ADDRESS_ONE;
          end
          if (pop) begin
            read_pointer_reg <= (read_pointer_reg == ADDRESS_LAST) ? ADDRESS_ZERO :
                read_pointer_reg + ADDRESS_ONE;
          end
        end
      end

      assign m_valid = count_reg != COUNT_ZERO;
      assign m_data  = storage[read_pointer_reg];

    end else begin : ram_storage

      // RAM STORAGE WITH PREFETCH
      // Words go straight to a three-word output queue while the RAM holds nothing, and
      // otherwise through the RAM. A read or a bypass is taken only when the queue has room
      // for it without counting this cycle's pop, so m_ready never reaches the RAM enable.
      // The queue never runs dry while the RAM holds words, so m_valid is high exactly when
      // count is not zero, as in the flop FIFO.
      localparam [1:0] QUEUE_ZERO = 2'd0;
      localparam [1:0] QUEUE_ONE = 2'd1;
      localparam [1:0] QUEUE_TWO = 2'd2;
      localparam [1:0] QUEUE_FULL = 2'd3;

      reg [ADDRESS_W-1:0] write_pointer_reg;
      reg [ADDRESS_W-1:0] read_pointer_reg;
      reg [COUNT_W-1:0] ram_count_reg;
      reg [COUNT_W-1:0] ram_count_next;
      reg read_pending_reg;
      reg [1:0] queue_count_reg;
      reg [1:0] queue_count_next;
      reg [WIDTH-1:0] head_data_reg;
      reg [WIDTH-1:0] head_data_next;
      reg [WIDTH-1:0] second_data_reg;
      reg [WIDTH-1:0] second_data_next;
      reg [WIDTH-1:0] third_data_reg;
      reg [WIDTH-1:0] third_data_next;
      wire [WIDTH-1:0] read_data;

      wire ram_empty = ram_count_reg == COUNT_ZERO;
      wire queue_room = (queue_count_reg == QUEUE_TWO) ? !read_pending_reg :
          queue_count_reg != QUEUE_FULL;
      wire bypass = push && ram_empty && queue_room;
      wire ram_write = push && !bypass;
      wire read_issue = !ram_empty && queue_room;
      wire [1:0] queue_kept = pop ? queue_count_reg - QUEUE_ONE : queue_count_reg;
      wire [1:0] bypass_slot = read_pending_reg ? queue_kept + QUEUE_ONE : queue_kept;

      bru_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) ram (
          .clk          (clk),
          .rst          (rst),
          .write_enable (ram_write),
          .write_address(write_pointer_reg),
          .write_data   (s_data),
          .read_enable  (read_issue),
          .read_address (read_pointer_reg),
          .read_data    (read_data)
      );

      // RAM OCCUPANCY
      always @* begin
        case ({
          ram_write, read_issue
        })
          2'b10:   ram_count_next = ram_count_reg + COUNT_ONE;
          2'b01:   ram_count_next = ram_count_reg - COUNT_ONE;
          default: ram_count_next = ram_count_reg;
        endcase
      end

      // OUTPUT QUEUE
      // RAM data lands behind the kept words and a bypassed word behind that.
      always @* begin
        head_data_next   = pop ? second_data_reg : head_data_reg;
        second_data_next = pop ? third_data_reg : second_data_reg;
        third_data_next  = third_data_reg;
        if (read_pending_reg) begin
          case (queue_kept)
            QUEUE_ZERO: head_data_next = read_data;
            QUEUE_ONE:  second_data_next = read_data;
            default:    third_data_next = read_data;
          endcase
        end
        if (bypass) begin
          case (bypass_slot)
            QUEUE_ZERO: head_data_next = s_data;
            QUEUE_ONE:  second_data_next = s_data;
            default:    third_data_next = s_data;
          endcase
        end
        case ({
          read_pending_reg, bypass
        })
          2'b11:   queue_count_next = queue_kept + QUEUE_TWO;
          2'b10:   queue_count_next = queue_kept + QUEUE_ONE;
          2'b01:   queue_count_next = queue_kept + QUEUE_ONE;
          default: queue_count_next = queue_kept;
        endcase
      end

      always @(posedge clk) begin
        if (rst) begin
          write_pointer_reg <= ADDRESS_ZERO;
          read_pointer_reg  <= ADDRESS_ZERO;
          ram_count_reg     <= COUNT_ZERO;
          read_pending_reg  <= 1'b0;
          queue_count_reg   <= QUEUE_ZERO;
        end else begin
          if (ram_write) begin
            write_pointer_reg <= (write_pointer_reg == ADDRESS_LAST) ? ADDRESS_ZERO :
                write_pointer_reg + ADDRESS_ONE;
          end
          if (read_issue) begin
            read_pointer_reg <= (read_pointer_reg == ADDRESS_LAST) ? ADDRESS_ZERO :
                read_pointer_reg + ADDRESS_ONE;
          end
          ram_count_reg    <= ram_count_next;
          read_pending_reg <= read_issue;
          queue_count_reg  <= queue_count_next;
        end
      end

      always @(posedge clk) begin
        head_data_reg   <= head_data_next;
        second_data_reg <= second_data_next;
        third_data_reg  <= third_data_next;
      end

      assign m_valid = queue_count_reg != QUEUE_ZERO;
      assign m_data  = head_data_reg;

    end
  endgenerate

endmodule
