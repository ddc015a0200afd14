// Deficit round robin between AXI write and read address issue, weighted in bytes.
module bru_mem_if_arbiter (
    clk,
    rst,
    cfg_mem_write_weight,
    cfg_mem_read_weight,
    write_valid,
    write_busy,
    write_length,
    write_accepted,
    read_valid,
    read_busy,
    read_length,
    read_accepted,
    write_grant,
    read_grant
);

  // PARAMETERS
  localparam WEIGHT_W = 16;
  localparam AXI_LEN_W = 8;
  localparam DEFICIT_W = WEIGHT_W + 1;  // a quantum plus the carry of less than one burst
  localparam BEAT_W = 5;  // 32-byte beats
  localparam [DEFICIT_W-1:0] DEFICIT_ZERO = 0;
  localparam TURN_WRITE = 1'b0;
  localparam TURN_READ = 1'b1;
  localparam WAIT_W = 9;
  // Twice the longest burst of 128 beats, so a write address that only waits for an address
  // budget of one beat a cycle never reaches it.
  localparam [WAIT_W-1:0] WRITE_STALL_CYCLES = 256;

  // PORTS
  input wire clk;
  input wire rst;
  input wire [WEIGHT_W-1:0] cfg_mem_write_weight;
  input wire [WEIGHT_W-1:0] cfg_mem_read_weight;
  input wire write_valid;
  input wire write_busy;  // a burst is on its way to the address queue
  input wire [AXI_LEN_W-1:0] write_length;
  input wire write_accepted;
  input wire read_valid;
  input wire read_busy;
  input wire [AXI_LEN_W-1:0] read_length;
  input wire read_accepted;
  output wire write_grant;
  output wire read_grant;

  // BURST BYTES
  wire [AXI_LEN_W:0] write_beats = {1'b0, write_length} + {{AXI_LEN_W{1'b0}}, 1'b1};
  wire [AXI_LEN_W:0] read_beats = {1'b0, read_length} + {{AXI_LEN_W{1'b0}}, 1'b1};
  wire [DEFICIT_W-1:0] write_bytes = {
    {(DEFICIT_W - AXI_LEN_W - 1 - BEAT_W) {1'b0}}, write_beats, {BEAT_W{1'b0}}
  };
  wire [DEFICIT_W-1:0] read_bytes = {
    {(DEFICIT_W - AXI_LEN_W - 1 - BEAT_W) {1'b0}}, read_beats, {BEAT_W{1'b0}}
  };
  wire [DEFICIT_W-1:0] write_quantum = {1'b0, cfg_mem_write_weight};
  wire [DEFICIT_W-1:0] read_quantum = {1'b0, cfg_mem_read_weight};

  // TURNS
  // A grant is held until its address handshake, so AWVALID and ARVALID never drop early.
  // A direction that starts waiting while the other runs alone gets the next turn with a
  // full quantum, so a read waits for at most the write burst already granted. While both
  // have work, a direction whose burst is still being formed lets its rival issue what
  // the rival can pay for, or passes the turn, so the rival is always charged and a read
  // stuck behind a write never stops that write. A quantum is added only to a direction
  // with a burst it cannot yet pay for, which bounds each deficit by a quantum and a burst.
  reg write_grant_reg;
  reg read_grant_reg;
  reg turn_reg;
  reg [DEFICIT_W-1:0] write_deficit_reg;
  reg [DEFICIT_W-1:0] read_deficit_reg;

  wire granted = write_grant_reg || read_grant_reg;
  wire finished = (write_grant_reg && write_accepted) || (read_grant_reg && read_accepted);
  wire write_covered = write_deficit_reg >= write_bytes;
  wire read_covered = read_deficit_reg >= read_bytes;
  wire [DEFICIT_W-1:0] write_left = write_deficit_reg - write_bytes;
  wire [DEFICIT_W-1:0] read_left = read_deficit_reg - read_bytes;
  wire [DEFICIT_W-1:0] write_topped = write_deficit_reg + write_quantum;
  wire [DEFICIT_W-1:0] read_topped = read_deficit_reg + read_quantum;
  wire write_active = write_valid || write_busy;
  wire read_active = read_valid || read_busy;

  // WEIGHT CHANGE
  // A deficit earned under a larger quantum would outlast a smaller MEM_WEIGHT, so a change
  // of either weight restarts both deficits as after reset, in the first decision cycle after it.
  reg [WEIGHT_W-1:0] write_weight_reg;
  reg [WEIGHT_W-1:0] read_weight_reg;
  reg weight_changed_reg;

  wire weight_change = cfg_mem_write_weight != write_weight_reg ||
      cfg_mem_read_weight != read_weight_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_weight_reg   <= cfg_mem_write_weight;
      read_weight_reg    <= cfg_mem_read_weight;
      weight_changed_reg <= 1'b0;
    end else begin
      write_weight_reg <= cfg_mem_write_weight;
      read_weight_reg  <= cfg_mem_read_weight;
      if (weight_change) begin
        weight_changed_reg <= 1'b1;
      end else if (!finished) begin
        weight_changed_reg <= 1'b0;
      end
    end
  end

  // STALLED WRITE ADDRESS
  // AWVALID must stay up until AWREADY, however long the subordinate holds it. A write grant
  // that has waited WRITE_STALL_CYCLES gives reads one turn beside it, charged like any read
  // turn. The turn ends at the first read its deficit cannot pay for, and the wait starts
  // again, so a subordinate that takes AR ahead of AW sees AW alone for that long every turn.
  reg [WAIT_W-1:0] write_wait_reg;
  reg read_turn_reg;  // the turn beside the stalled write has made its first decision

  wire write_stalled = write_wait_reg == WRITE_STALL_CYCLES;
  wire beside_decision = !finished && !weight_changed_reg && write_stalled && read_valid &&
      !read_grant_reg;
  wire beside_grant = beside_decision && read_covered;
  wire beside_top_up = beside_decision && !read_covered && !read_turn_reg;
  wire beside_end = beside_decision && !read_covered && read_turn_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_wait_reg <= {WAIT_W{1'b0}};
      read_turn_reg  <= 1'b0;
    end else if (!write_grant_reg || write_accepted || beside_end) begin
      write_wait_reg <= {WAIT_W{1'b0}};
      read_turn_reg  <= 1'b0;
    end else begin
      if (!write_stalled) begin
        write_wait_reg <= write_wait_reg + {{(WAIT_W - 1) {1'b0}}, 1'b1};
      end
      if (beside_decision) begin
        read_turn_reg <= 1'b1;
      end
    end
  end

  // Only a granted valid may meet its ready, and a new decision waits for the cycle after a
  // handshake, because the burst at the head of each queue changes with it.
  always @(posedge clk) begin
    if (rst) begin
      write_grant_reg   <= 1'b0;
      read_grant_reg    <= 1'b0;
      turn_reg          <= TURN_READ;
      write_deficit_reg <= DEFICIT_ZERO;
      read_deficit_reg  <= read_quantum;
    end else if (finished) begin
      if (write_accepted) begin
        write_grant_reg <= 1'b0;
      end
      if (read_accepted) begin
        read_grant_reg <= 1'b0;
      end
    end else if (weight_changed_reg) begin
      write_deficit_reg <= DEFICIT_ZERO;
      read_deficit_reg  <= read_quantum;
    end else if (write_stalled) begin
      if (beside_grant) begin
        read_grant_reg   <= 1'b1;
        read_deficit_reg <= read_left;
      end else if (beside_top_up) begin
        read_deficit_reg <= read_topped;
      end
    end else if (!granted) begin
      case ({
        write_active, read_active
      })
        2'b10: begin
          if (write_valid) begin
            write_grant_reg   <= 1'b1;
            turn_reg          <= TURN_READ;
            write_deficit_reg <= DEFICIT_ZERO;
            read_deficit_reg  <= read_quantum;
          end
        end
        2'b01: begin
          if (read_valid) begin
            read_grant_reg    <= 1'b1;
            turn_reg          <= TURN_WRITE;
            read_deficit_reg  <= DEFICIT_ZERO;
            write_deficit_reg <= write_quantum;
          end
        end
        2'b11: begin
          if (turn_reg == TURN_WRITE) begin
            if (write_valid && write_covered) begin
              write_grant_reg   <= 1'b1;
              write_deficit_reg <= write_left;
            end else if (write_valid || (read_valid && !read_covered)) begin
              turn_reg <= TURN_READ;
              if (read_valid && !read_covered) begin
                read_deficit_reg <= read_topped;
              end
            end else if (read_valid) begin
              read_grant_reg   <= 1'b1;
              read_deficit_reg <= read_left;
            end
          end else begin
            if (read_valid && read_covered) begin
              read_grant_reg   <= 1'b1;
              read_deficit_reg <= read_left;
            end else if (read_valid || (write_valid && !write_covered)) begin
              turn_reg <= TURN_WRITE;
              if (write_valid && !write_covered) begin
                write_deficit_reg <= write_topped;
              end
            end else if (write_valid) begin
              write_grant_reg   <= 1'b1;
              write_deficit_reg <= write_left;
            end
          end
        end
        default: begin
          turn_reg          <= TURN_READ;
          write_deficit_reg <= DEFICIT_ZERO;
          read_deficit_reg  <= read_quantum;
        end
      endcase
    end
  end

  assign write_grant = write_grant_reg && !rst;
  assign read_grant  = read_grant_reg && !rst;

endmodule
