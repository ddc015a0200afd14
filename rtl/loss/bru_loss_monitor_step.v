// Intake rate steps of all destinations, one destination per cycle.
module bru_loss_monitor_step #(
    parameter NUM_DESTS = 32
) (
    clk,
    rst,
    s_tick,
    row_write,
    row_start,
    row_index,
    row_intake_rate,
    row_loss_backoff,
    row_rto_min,
    clear_valid,
    clear_index,
    s_dest_loss_level,
    s_dest_srtt,
    s_dest_srtt_valid,
    m_dest_intake_rate,
    m_backoff_valid,
    m_backoff_dest
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  `include "bru_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam RATE_W = BRU_DEST_INTAKE_RATE_WIDTH;
  localparam THRESHOLD_W = BRU_DEST_WEIGHT_LOSS_BACKOFF_WIDTH;
  localparam TIME_W = BRU_DEST_RTO_MIN_WIDTH;
  localparam ROW_W = RATE_W + THRESHOLD_W + TIME_W;
  localparam RECOVER_SHIFT = 4;
  localparam FLOOR_SHIFT = 6;
  localparam [31:0] LAST_COUNT = NUM_DESTS - 1;
  localparam [DEST_INDEX_W-1:0] LAST_INDEX = LAST_COUNT[DEST_INDEX_W-1:0];
  localparam [DEST_INDEX_W-1:0] INDEX_ONE = 1;
  localparam [TIME_W-1:0] TIME_FULL = {TIME_W{1'b1}};
  localparam [TIME_W-1:0] TIME_ONE = {{(TIME_W - 1) {1'b0}}, 1'b1};
  localparam [ROW_W-1:0] ROW_RESET = {
    BRU_DEST_INTAKE_RATE_RESET, BRU_DEST_WEIGHT_LOSS_BACKOFF_RESET, BRU_DEST_RTO_MIN_RESET
  };

  // PORTS
  input wire clk;
  input wire rst;
  input wire s_tick;
  input wire row_write;
  input wire row_start;  // the row write starts a session
  // Destination codes from NUM_DESTS up are never configured, so the bits of the indices
  // above DEST_INDEX_W are zero and not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] row_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RATE_W-1:0] row_intake_rate;
  input wire [THRESHOLD_W-1:0] row_loss_backoff;
  input wire [TIME_W-1:0] row_rto_min;
  input wire clear_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BRU_DEST_W-1:0] clear_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_DESTS*THRESHOLD_W-1:0] s_dest_loss_level;  // loss rate in 1/256
  input wire [NUM_DESTS*TIME_W-1:0] s_dest_srtt;
  input wire [NUM_DESTS-1:0] s_dest_srtt_valid;
  output wire [NUM_DESTS*RATE_W-1:0] m_dest_intake_rate;
  output reg m_backoff_valid;
  output reg [BRU_DEST_W-1:0] m_backoff_dest;

  wire [DEST_INDEX_W-1:0] row_dest = row_index[DEST_INDEX_W-1:0];
  wire [DEST_INDEX_W-1:0] clear_dest = clear_index[DEST_INDEX_W-1:0];

  // DESTINATION STATE
  // The effective rate and the flags are flip-flops, because the rates leave the unit all at
  // once and a row write compares the rate of its destination. The row fields and the step
  // period count sit in two RAMs that the scan reads one destination per cycle.
  reg [NUM_DESTS*RATE_W-1:0] rate_reg;
  reg [NUM_DESTS-1:0] backed_reg;  // rate below the row's rate
  reg [NUM_DESTS-1:0] tick_pending_reg;
  reg [NUM_DESTS-1:0] period_clear_reg;  // count ticks from zero at the next visit
  reg [NUM_DESTS-1:0] restore_pending_reg;  // rate returns to the row's rate

  // RATE RESTORE
  // A take returns the rate to the row's rate, which is read from the row RAM in the cycle
  // after the take and written in the cycle after that. The read takes the RAM's port from the
  // scan for one cycle. A row write of the destination in between gives the rate itself.
  reg restore_read_reg;
  reg [DEST_INDEX_W-1:0] restore_read_index_reg;
  reg restore_write_reg;
  reg [DEST_INDEX_W-1:0] restore_write_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      restore_read_reg  <= 1'b0;
      restore_write_reg <= 1'b0;
    end else begin
      restore_read_reg  <= clear_valid;
      restore_write_reg <= restore_read_reg;
    end
  end

  always @(posedge clk) begin
    restore_read_index_reg  <= clear_dest;
    restore_write_index_reg <= restore_read_index_reg;
  end

  // R: RAM READ
  // The scan visits every destination once per NUM_DESTS cycles, and ticks come further apart
  // than that, so one pending bit per destination holds its tick until a visit takes it. A
  // tick that arrives while a visit reads the bit stays for the next visit.
  reg [DEST_INDEX_W-1:0] scan_index_reg;  // destination in the read cycle
  reg read_stale_reg;

  wire [DEST_INDEX_W-1:0] scan_next = (scan_index_reg == LAST_INDEX) ? {DEST_INDEX_W{1'b0}} :
      scan_index_reg + INDEX_ONE;
  wire read_hit = (clear_valid && clear_dest == scan_index_reg) ||
      (row_write && row_dest == scan_index_reg);

  always @(posedge clk) begin
    if (rst) begin
      scan_index_reg <= {DEST_INDEX_W{1'b0}};
      read_stale_reg <= 1'b1;
    end else begin
      scan_index_reg <= scan_next;
      read_stale_reg <= read_hit || restore_read_reg;
    end
  end

  wire row_read_enable = 1'b1;
  wire [DEST_INDEX_W-1:0] row_read_address = restore_read_reg ? restore_read_index_reg :
      scan_index_reg;
  wire [ROW_W-1:0] row_read_data;
  wire [TIME_W-1:0] elapsed_read_data;
  wire elapsed_write;
  wire [TIME_W-1:0] elapsed_write_data;

  bru_ram_1r1w #(
      .WIDTH      (ROW_W),
      .DEPTH      (NUM_DESTS),
      .FORCE_MACRO(1)
  ) row_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (row_write),
      .write_address(row_dest),
      .write_data   ({row_intake_rate, row_loss_backoff, row_rto_min}),
      .read_enable  (row_read_enable),
      .read_address (row_read_address),
      .read_data    (row_read_data)
  );

  // V: VISIT READ
  reg visit_index_valid_reg;
  reg [DEST_INDEX_W-1:0] visit_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      visit_index_valid_reg <= 1'b0;
    end else begin
      visit_index_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    visit_index_reg <= scan_index_reg;
  end

  // The RAMs hold no reset value, so a row read before the first row write of its destination
  // takes the register reset values instead.
  reg [NUM_DESTS-1:0] row_known_reg;

  wire [DEST_INDEX_W-1:0] visit_index = visit_index_reg;
  wire [ROW_W-1:0] visit_row = row_known_reg[visit_index] ? row_read_data : ROW_RESET;
  wire [RATE_W-1:0] read_row_rate = visit_row[ROW_W-1-:RATE_W];
  wire [THRESHOLD_W-1:0] read_backoff_threshold = visit_row[TIME_W+:THRESHOLD_W];
  wire [TIME_W-1:0] read_rto_min = visit_row[TIME_W-1:0];
  wire [RATE_W-1:0] read_rate = rate_reg[visit_index*RATE_W+:RATE_W];
  wire [TIME_W-1:0] read_elapsed = period_clear_reg[visit_index] ? {TIME_W{1'b0}} :
      elapsed_read_data;
  wire [TIME_W-1:0] read_period = s_dest_srtt_valid[visit_index] ?
      s_dest_srtt[visit_index*TIME_W+:TIME_W] : read_rto_min;
  wire [RATE_W-1:0] read_half = read_rate >> 1;
  wire [RATE_W-1:0] read_floor = read_row_rate >> FLOOR_SHIFT;
  wire visit_hit = (clear_valid && clear_dest == visit_index) ||
      (row_write && row_dest == visit_index);

  // C: COMPUTE AND WRITE
  reg visit_valid_reg;
  reg visit_stale_reg;
  reg [DEST_INDEX_W-1:0] step_index_reg;
  reg visit_tick_reg;
  reg visit_backed_reg;
  reg [RATE_W-1:0] visit_rate_reg;
  reg [RATE_W-1:0] visit_row_rate_reg;
  reg [RATE_W-1:0] visit_down_reg;
  reg [RATE_W:0] visit_sum_reg;
  reg [TIME_W-1:0] visit_elapsed_reg;
  reg [TIME_W-1:0] visit_period_less_reg;
  reg [THRESHOLD_W-1:0] visit_loss_reg;
  reg [THRESHOLD_W-1:0] visit_backoff_threshold_reg;

  always @(posedge clk) begin
    if (rst) begin
      visit_valid_reg <= 1'b0;
      visit_stale_reg <= 1'b0;
    end else begin
      visit_valid_reg <= visit_index_valid_reg;
      visit_stale_reg <= read_stale_reg || visit_hit;
    end
  end

  always @(posedge clk) begin
    step_index_reg              <= visit_index;
    visit_tick_reg              <= tick_pending_reg[visit_index];
    visit_backed_reg            <= backed_reg[visit_index];
    visit_rate_reg              <= read_rate;
    visit_row_rate_reg          <= read_row_rate;
    visit_down_reg              <= (read_half > read_floor) ? read_half : read_floor;
    visit_sum_reg               <= {1'b0, read_rate} + {1'b0, read_row_rate >> RECOVER_SHIFT};
    visit_elapsed_reg           <= read_elapsed;
    visit_period_less_reg       <= (read_period == {TIME_W{1'b0}}) ? {TIME_W{1'b0}} : read_period - TIME_ONE;
    visit_loss_reg              <= s_dest_loss_level[visit_index*THRESHOLD_W+:THRESHOLD_W];
    visit_backoff_threshold_reg <= read_backoff_threshold;
  end

  // A row write or a take of the visited destination in any cycle of the visit wins, and the
  // visit is dropped, as is one whose row read gave way to a rate restore. Its tick stays
  // pending for the next round unless a clear ends it.
  wire step_hit = (clear_valid && clear_dest == step_index_reg) ||
      (row_write && row_dest == step_index_reg);
  wire visit_apply = visit_valid_reg && !visit_stale_reg && !step_hit;

  wire loss_high = (visit_backoff_threshold_reg != {THRESHOLD_W{1'b0}}) &&
      (visit_loss_reg >= visit_backoff_threshold_reg);
  wire step_due = visit_tick_reg && (visit_elapsed_reg >= visit_period_less_reg);
  wire backoff = step_due && loss_high;
  wire recover = step_due && !loss_high && visit_backed_reg;
  wire [RATE_W-1:0] rate_up = (visit_sum_reg >= {1'b0, visit_row_rate_reg}) ?
      visit_row_rate_reg : visit_sum_reg[RATE_W-1:0];

  reg [RATE_W-1:0] step_rate;
  reg step_backed;
  reg [TIME_W-1:0] step_elapsed;

  always @* begin
    step_rate    = visit_rate_reg;
    step_backed  = visit_backed_reg;
    step_elapsed = visit_elapsed_reg;
    if (backoff) begin
      step_rate    = visit_down_reg;
      step_backed  = visit_down_reg != visit_row_rate_reg;
      step_elapsed = {TIME_W{1'b0}};
    end else if (recover) begin
      step_rate    = rate_up;
      step_backed  = rate_up != visit_row_rate_reg;
      step_elapsed = {TIME_W{1'b0}};
    end else if (visit_tick_reg && visit_elapsed_reg != TIME_FULL) begin
      step_elapsed = visit_elapsed_reg + TIME_ONE;
    end
  end

  // PERIOD COUNTS
  assign elapsed_write      = visit_apply;
  assign elapsed_write_data = step_elapsed;

  bru_ram_1r1w #(
      .WIDTH      (TIME_W),
      .DEPTH      (NUM_DESTS),
      .FORCE_MACRO(1)
  ) elapsed_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (elapsed_write),
      .write_address(step_index_reg),
      .write_data   (elapsed_write_data),
      .read_enable  (1'b1),
      .read_address (scan_index_reg),
      .read_data    (elapsed_read_data)
  );

  // ROW WRITE RATE
  // A new INTAKE.RATE takes effect at once unless the rate is backed off below it.
  wire [RATE_W-1:0] row_old_rate = rate_reg[row_dest*RATE_W+:RATE_W];
  wire row_takes_rate = !backed_reg[row_dest] || (row_old_rate >= row_intake_rate);
  wire [RATE_W-1:0] restore_rate = row_read_data[ROW_W-1-:RATE_W];

  // TABLE WRITES
  // A clear (a take or a session start) comes first, then a row write, then the rate restore,
  // then the visit. A clear that meets a row write of its destination takes the row's rate.
  genvar d;
  generate
    for (d = 0; d < NUM_DESTS; d = d + 1) begin : dest
      localparam [DEST_INDEX_W-1:0] INDEX = d;
      wire written = row_write && row_dest == INDEX;
      wire taken = clear_valid && clear_dest == INDEX;
      wire cleared = taken || (written && row_start);
      wire restored = restore_write_reg && restore_write_index_reg == INDEX &&
          restore_pending_reg[d];
      wire visited = visit_apply && step_index_reg == INDEX;

      always @(posedge clk) begin
        if (rst) begin
          rate_reg[d*RATE_W+:RATE_W] <= BRU_DEST_INTAKE_RATE_RESET;
          backed_reg[d]              <= 1'b0;
          restore_pending_reg[d]     <= 1'b0;
        end else if (written) begin
          if (cleared || restore_pending_reg[d] || row_takes_rate) begin
            rate_reg[d*RATE_W+:RATE_W] <= row_intake_rate;
            backed_reg[d]              <= 1'b0;
          end
          restore_pending_reg[d] <= 1'b0;
        end else if (taken) begin
          backed_reg[d]          <= 1'b0;
          restore_pending_reg[d] <= 1'b1;
        end else if (restored) begin
          rate_reg[d*RATE_W+:RATE_W] <= restore_rate;
          restore_pending_reg[d]     <= 1'b0;
        end else if (visited) begin
          rate_reg[d*RATE_W+:RATE_W] <= step_rate;
          backed_reg[d]              <= step_backed;
        end
      end

      always @(posedge clk) begin
        if (rst || cleared) begin
          period_clear_reg[d] <= 1'b1;
          tick_pending_reg[d] <= 1'b0;
        end else begin
          if (visited) begin
            period_clear_reg[d] <= 1'b0;
          end
          if (s_tick) begin
            tick_pending_reg[d] <= 1'b1;
          end else if (visited && visit_tick_reg) begin
            tick_pending_reg[d] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          row_known_reg[d] <= 1'b0;
        end else if (written) begin
          row_known_reg[d] <= 1'b1;
        end
      end
    end
  endgenerate

  // OUTPUTS
  always @(posedge clk) begin
    if (rst) begin
      m_backoff_valid <= 1'b0;
    end else begin
      m_backoff_valid <= visit_apply && backoff;
    end
  end

  always @(posedge clk) begin
    m_backoff_dest <= {{(BRU_DEST_W - DEST_INDEX_W) {1'b0}}, step_index_reg};
  end

  assign m_dest_intake_rate = rate_reg;

endmodule
