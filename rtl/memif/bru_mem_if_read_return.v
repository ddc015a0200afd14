// AXI4 read data: out-of-order beats into the reorder buffer, metadata check, retry and give-up.
module bru_mem_if_read_return #(
    parameter PORTS        = 4,
    parameter QUEUE_WORDS  = 512,
    parameter QUEUE_FRAMES = 4,
    parameter NOCOPY_DEPTH = 16,
    parameter AXI_ID_W     = 4
) (
    clk,
    rst,
    accept_valid,
    accept_context,
    start_valid,
    start_context,
    start_bursts,
    emit_valid,
    emit_id,
    emit_context,
    emit_last_beat,
    emit_ram_start,
    emit_first,
    emit_seq,
    emit_dest,
    emit_slot,
    emit_epoch,
    emit_pos,
    emit_retries,
    ar_accepted,
    ar_accepted_id,
    id_free_valid,
    id_free,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    write_valid,
    write_desc,
    write_port,
    write_address,
    write_index,
    write_data,
    done_valid,
    drop_valid,
    event_context,
    retry_valid,
    retry_context,
    skip_valid,
    skip_ready,
    skip_context,
    skip_dest,
    skip_pos,
    skip_slot,
    nocopy_valid,
    nocopy_ready,
    nocopy_dest,
    nocopy_pos,
    nocopy_slot,
    nocopy_count,
    m_err_read,
    read_unexpected
);

  // The shared definitions hold every field of the block and most are not used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PARAMETERS
  localparam IDS = 1 << AXI_ID_W;
  localparam WORD_ADDRESS_W = $clog2(QUEUE_WORDS);
  localparam INDEX_W = $clog2(QUEUE_FRAMES);
  localparam CONTEXTS = PORTS * QUEUE_FRAMES;
  localparam CONTEXT_W = $clog2(CONTEXTS);
  localparam NOCOPY_COUNT_W = $clog2(NOCOPY_DEPTH + 1);
  localparam NOCOPY_W = BRU_DEST_W + BRU_POS_W + BRU_SLOT_W;
  localparam BEATS_W = 9;
  localparam BURSTS_W = 2;
  localparam ATTEMPT_W = 2;
  localparam [ATTEMPT_W-1:0] RETRY_LIMIT = 3;
  localparam [ATTEMPT_W-1:0] ATTEMPT_ONE = 1;
  localparam [BURSTS_W-1:0] BURSTS_ONE = 1;
  localparam [BEATS_W-1:0] BEAT_ONE = 1;
  localparam [BEATS_W-1:0] BEAT_MAX = {BEATS_W{1'b1}};
  localparam RETX_FLAG = BRU_META_FLAGS_LSB + BRU_FLAG_RETX;

  // PORTS
  input wire clk;
  input wire rst;
  input wire accept_valid;
  input wire [CONTEXT_W-1:0] accept_context;
  input wire start_valid;
  input wire [CONTEXT_W-1:0] start_context;
  input wire [BURSTS_W-1:0] start_bursts;
  input wire emit_valid;
  input wire [AXI_ID_W-1:0] emit_id;
  input wire [CONTEXT_W-1:0] emit_context;
  input wire [BEATS_W-1:0] emit_last_beat;
  input wire [WORD_ADDRESS_W-1:0] emit_ram_start;
  input wire emit_first;
  input wire [BRU_SEQ_W-1:0] emit_seq;
  input wire [BRU_DEST_W-1:0] emit_dest;
  input wire [BRU_SLOT_W-1:0] emit_slot;
  input wire [BRU_EPOCH_W-1:0] emit_epoch;
  input wire [BRU_POS_W-1:0] emit_pos;
  input wire [BRU_RETRY_W-1:0] emit_retries;
  input wire ar_accepted;
  input wire [AXI_ID_W-1:0] ar_accepted_id;
  output wire id_free_valid;
  output wire [AXI_ID_W-1:0] id_free;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [BRU_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  output wire write_valid;
  output wire write_desc;
  output wire [BRU_PORT_W-1:0] write_port;
  output wire [WORD_ADDRESS_W-1:0] write_address;
  output wire [INDEX_W-1:0] write_index;
  output wire [BRU_DATA_W-1:0] write_data;
  output wire done_valid;
  output wire drop_valid;
  output wire [CONTEXT_W-1:0] event_context;
  output wire retry_valid;
  output wire [CONTEXT_W-1:0] retry_context;
  input wire skip_valid;  // a read of a slot without a copy, ended before any AR
  output wire skip_ready;
  input wire [CONTEXT_W-1:0] skip_context;
  input wire [BRU_DEST_W-1:0] skip_dest;
  input wire [BRU_POS_W-1:0] skip_pos;
  input wire [BRU_SLOT_W-1:0] skip_slot;
  output wire nocopy_valid;
  input wire nocopy_ready;
  output wire [BRU_DEST_W-1:0] nocopy_dest;
  output wire [BRU_POS_W-1:0] nocopy_pos;
  output wire [BRU_SLOT_W-1:0] nocopy_slot;
  output wire [NOCOPY_COUNT_W-1:0] nocopy_count;
  output wire m_err_read;
  output wire read_unexpected;

  // BURSTS BY ID
  // An ID is outstanding from its AR handshake to its RLAST. Beats past the expected count
  // are dropped, so a late RLAST never writes outside its frame.
  reg [IDS-1:0] outstanding_reg;
  reg [IDS*CONTEXT_W-1:0] id_context_reg;
  reg [IDS*BEATS_W-1:0] id_last_beat_reg;
  reg [IDS*BEATS_W-1:0] id_count_reg;
  reg [IDS*WORD_ADDRESS_W-1:0] id_ram_start_reg;
  reg [IDS-1:0] id_first_reg;
  reg [IDS*BRU_SEQ_W-1:0] id_seq_reg;
  reg [IDS*BRU_DEST_W-1:0] id_dest_reg;
  reg [IDS*BRU_SLOT_W-1:0] id_slot_reg;
  reg [IDS*BRU_EPOCH_W-1:0] id_epoch_reg;
  reg [IDS*BRU_POS_W-1:0] id_pos_reg;
  reg [IDS*BRU_RETRY_W-1:0] id_retries_reg;
  integer id;

  // BEAT INPUT
  reg beat_valid_reg;
  reg [AXI_ID_W-1:0] beat_id_reg;
  reg [BRU_DATA_W-1:0] beat_data_reg;
  reg [1:0] beat_resp_reg;
  reg beat_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= m_axi_rvalid;
    end
  end

  always @(posedge clk) begin
    beat_id_reg   <= m_axi_rid;
    beat_data_reg <= m_axi_rdata;
    beat_resp_reg <= m_axi_rresp;
    beat_last_reg <= m_axi_rlast;
  end

  assign m_axi_rready = !rst;

  // BEAT LOOKUP
  wire [CONTEXT_W-1:0] look_context = id_context_reg[beat_id_reg*CONTEXT_W+:CONTEXT_W];
  wire [BEATS_W-1:0] look_last_beat = id_last_beat_reg[beat_id_reg*BEATS_W+:BEATS_W];
  wire [BEATS_W-1:0] look_count = id_count_reg[beat_id_reg*BEATS_W+:BEATS_W];
  wire [WORD_ADDRESS_W-1:0] look_ram_start =
      id_ram_start_reg[beat_id_reg*WORD_ADDRESS_W+:WORD_ADDRESS_W];
  wire look_first = id_first_reg[beat_id_reg];
  wire expected = beat_valid_reg && outstanding_reg[beat_id_reg];
  wire unexpected = beat_valid_reg && !outstanding_reg[beat_id_reg];
  wire in_range = look_count <= look_last_beat;
  wire at_last = look_count == look_last_beat;
  wire beat_error = beat_resp_reg != BRU_RESP_OKAY || !in_range || (beat_last_reg != at_last);
  wire burst_end = expected && beat_last_reg;
  wire [BEATS_W-1:0] count_next = (look_count == BEAT_MAX) ? look_count : look_count + BEAT_ONE;

  always @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= {IDS{1'b0}};
    end else begin
      for (id = 0; id < IDS; id = id + 1) begin
        if (ar_accepted && ar_accepted_id == id[AXI_ID_W-1:0]) begin
          outstanding_reg[id] <= 1'b1;
        end else if (burst_end && beat_id_reg == id[AXI_ID_W-1:0]) begin
          outstanding_reg[id] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (id = 0; id < IDS; id = id + 1) begin
      if (emit_valid && emit_id == id[AXI_ID_W-1:0]) begin
        id_context_reg[id*CONTEXT_W+:CONTEXT_W] <= emit_context;
        id_last_beat_reg[id*BEATS_W+:BEATS_W] <= emit_last_beat;
        id_count_reg[id*BEATS_W+:BEATS_W] <= {BEATS_W{1'b0}};
        id_ram_start_reg[id*WORD_ADDRESS_W+:WORD_ADDRESS_W] <= emit_ram_start;
        id_first_reg[id] <= emit_first;
        id_seq_reg[id*BRU_SEQ_W+:BRU_SEQ_W] <= emit_seq;
        id_dest_reg[id*BRU_DEST_W+:BRU_DEST_W] <= emit_dest;
        id_slot_reg[id*BRU_SLOT_W+:BRU_SLOT_W] <= emit_slot;
        id_epoch_reg[id*BRU_EPOCH_W+:BRU_EPOCH_W] <= emit_epoch;
        id_pos_reg[id*BRU_POS_W+:BRU_POS_W] <= emit_pos;
        id_retries_reg[id*BRU_RETRY_W+:BRU_RETRY_W] <= emit_retries;
      end else if (expected && beat_id_reg == id[AXI_ID_W-1:0]) begin
        id_count_reg[id*BEATS_W+:BEATS_W] <= count_next;
      end
    end
  end

  assign id_free_valid   = burst_end;
  assign id_free         = beat_id_reg;
  assign read_unexpected = unexpected;

  // BEAT STORE
  reg store_valid_reg;
  reg store_write_reg;
  reg store_meta_reg;
  reg store_error_reg;
  reg store_end_reg;
  reg [CONTEXT_W-1:0] store_context_reg;
  reg [WORD_ADDRESS_W-1:0] store_address_reg;
  reg [BRU_DATA_W-1:0] store_data_reg;
  reg [BRU_SEQ_W-1:0] store_seq_reg;
  reg [BRU_DEST_W-1:0] store_dest_reg;
  reg [BRU_SLOT_W-1:0] store_slot_reg;
  reg [BRU_EPOCH_W-1:0] store_epoch_reg;
  reg [BRU_POS_W-1:0] store_pos_reg;
  reg [BRU_RETRY_W-1:0] store_retries_reg;

  always @(posedge clk) begin
    if (rst) begin
      store_valid_reg <= 1'b0;
    end else begin
      store_valid_reg <= expected;
    end
  end

  always @(posedge clk) begin
    store_write_reg   <= in_range;
    store_meta_reg    <= look_first && look_count == {BEATS_W{1'b0}};
    store_error_reg   <= beat_error;
    store_end_reg     <= beat_last_reg;
    store_context_reg <= look_context;
    store_address_reg <= look_ram_start + look_count[WORD_ADDRESS_W-1:0];
    store_data_reg    <= beat_data_reg;
    store_seq_reg     <= id_seq_reg[beat_id_reg*BRU_SEQ_W+:BRU_SEQ_W];
    store_dest_reg    <= id_dest_reg[beat_id_reg*BRU_DEST_W+:BRU_DEST_W];
    store_slot_reg    <= id_slot_reg[beat_id_reg*BRU_SLOT_W+:BRU_SLOT_W];
    store_epoch_reg   <= id_epoch_reg[beat_id_reg*BRU_EPOCH_W+:BRU_EPOCH_W];
    store_pos_reg     <= id_pos_reg[beat_id_reg*BRU_POS_W+:BRU_POS_W];
    store_retries_reg <= id_retries_reg[beat_id_reg*BRU_RETRY_W+:BRU_RETRY_W];
  end

  // METADATA CHECK AND REWRITE
  wire mismatch = store_meta_reg && (
      store_data_reg[BRU_META_SEQ_LSB+:BRU_SEQ_W] != store_seq_reg ||
      store_data_reg[BRU_META_DEST_LSB+:BRU_DEST_W] != store_dest_reg ||
      store_data_reg[BRU_META_SLOT_LSB+:BRU_SLOT_W] != store_slot_reg);
  reg [BRU_DATA_W-1:0] rewritten;

  always @* begin
    rewritten = store_data_reg;
    rewritten[BRU_META_EPOCH_LSB+:BRU_EPOCH_W] = store_epoch_reg;
    rewritten[BRU_META_RETRIES_LSB+:BRU_RETRY_W] = store_retries_reg;
    rewritten[RETX_FLAG] = 1'b1;
  end

  assign write_valid   = store_valid_reg && store_write_reg && !rst;
  assign write_desc    = store_meta_reg;
  assign write_port    = store_context_reg[CONTEXT_W-1:INDEX_W];
  assign write_address = store_address_reg;
  assign write_index   = store_context_reg[INDEX_W-1:0];
  assign write_data    = store_meta_reg ? rewritten : store_data_reg;

  // ATTEMPTS
  // Errors of every beat of an attempt collect per context. The attempt ends with the end
  // of its last burst, one stage later, which reads the errors of all its beats.
  reg [CONTEXTS-1:0] error_reg;
  reg [CONTEXTS*BURSTS_W-1:0] bursts_left_reg;
  reg [CONTEXTS*ATTEMPT_W-1:0] attempts_reg;
  reg end_valid_reg;
  reg [CONTEXT_W-1:0] end_context_reg;
  reg [BRU_DEST_W-1:0] end_dest_reg;
  reg [BRU_POS_W-1:0] end_pos_reg;
  reg [BRU_SLOT_W-1:0] end_slot_reg;
  integer entry;

  wire store_failed = store_valid_reg && (store_error_reg || mismatch);

  always @(posedge clk) begin
    if (rst) begin
      end_valid_reg <= 1'b0;
    end else begin
      end_valid_reg <= store_valid_reg && store_end_reg;
    end
  end

  always @(posedge clk) begin
    end_context_reg <= store_context_reg;
    end_dest_reg    <= store_dest_reg;
    end_pos_reg     <= store_pos_reg;
    end_slot_reg    <= store_slot_reg;
  end

  wire [BURSTS_W-1:0] end_left = bursts_left_reg[end_context_reg*BURSTS_W+:BURSTS_W];
  wire [ATTEMPT_W-1:0] end_attempts = attempts_reg[end_context_reg*ATTEMPT_W+:ATTEMPT_W];
  wire attempt_end = end_valid_reg && end_left == BURSTS_ONE;
  wire attempt_error = error_reg[end_context_reg];
  wire attempt_ok = attempt_end && !attempt_error;
  wire give_up = attempt_end && attempt_error && end_attempts == RETRY_LIMIT;
  wire try_again = attempt_end && attempt_error && end_attempts != RETRY_LIMIT;

  always @(posedge clk) begin
    if (rst) begin
      error_reg <= {CONTEXTS{1'b0}};
      bursts_left_reg <= {(CONTEXTS * BURSTS_W) {1'b0}};
      attempts_reg <= {(CONTEXTS * ATTEMPT_W) {1'b0}};
    end else begin
      for (entry = 0; entry < CONTEXTS; entry = entry + 1) begin
        if (start_valid && start_context == entry[CONTEXT_W-1:0]) begin
          error_reg[entry] <= 1'b0;
        end else if (store_failed && store_context_reg == entry[CONTEXT_W-1:0]) begin
          error_reg[entry] <= 1'b1;
        end
        if (start_valid && start_context == entry[CONTEXT_W-1:0]) begin
          bursts_left_reg[entry*BURSTS_W+:BURSTS_W] <= start_bursts;
        end else if (end_valid_reg && end_context_reg == entry[CONTEXT_W-1:0]) begin
          bursts_left_reg[entry*BURSTS_W+:BURSTS_W] <= end_left - BURSTS_ONE;
        end
        if (accept_valid && accept_context == entry[CONTEXT_W-1:0]) begin
          attempts_reg[entry*ATTEMPT_W+:ATTEMPT_W] <= {ATTEMPT_W{1'b0}};
        end else if (try_again && end_context_reg == entry[CONTEXT_W-1:0]) begin
          attempts_reg[entry*ATTEMPT_W+:ATTEMPT_W] <= end_attempts + ATTEMPT_ONE;
        end
      end
    end
  end

  // SKIPPED READS
  // A skipped read ends like a read given up, in a cycle with no attempt ending, and it is not
  // a read error.
  assign skip_ready = !end_valid_reg && !rst;
  wire skip_take = skip_valid && skip_ready;
  wire drop_now = give_up || skip_take;
  wire [CONTEXT_W-1:0] drop_context = skip_take ? skip_context : end_context_reg;
  wire [BRU_SLOT_W-1:0] drop_slot = skip_take ? skip_slot : end_slot_reg;
  wire [BRU_DEST_W-1:0] drop_dest = skip_take ? skip_dest : end_dest_reg;
  wire [BRU_POS_W-1:0] drop_pos = skip_take ? skip_pos : end_pos_reg;

  // RESULTS
  reg done_valid_reg;
  reg drop_valid_reg;
  reg retry_valid_reg;
  reg err_read_reg;
  reg [CONTEXT_W-1:0] event_context_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg  <= 1'b0;
      drop_valid_reg  <= 1'b0;
      retry_valid_reg <= 1'b0;
      err_read_reg    <= 1'b0;
    end else begin
      done_valid_reg  <= attempt_ok;
      drop_valid_reg  <= drop_now;
      retry_valid_reg <= try_again;
      err_read_reg    <= give_up || try_again;
    end
  end

  always @(posedge clk) begin
    event_context_reg <= drop_context;
  end

  assign done_valid    = done_valid_reg && !rst;
  assign drop_valid    = drop_valid_reg && !rst;
  assign event_context = event_context_reg;
  assign retry_valid   = retry_valid_reg && !rst;
  assign retry_context = event_context_reg;
  assign m_err_read    = err_read_reg && !rst;

  // NO-COPY REPORTS
  // The intake keeps every entry that could still give up within the free entries here. The
  // read reference stays until the tracker has taken the report.
  wire [NOCOPY_W-1:0] nocopy_head;
  // Room is reserved at the read's intake, so the ready is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire nocopy_space;
  /* verilator lint_on UNUSEDSIGNAL */

  bru_fifo #(
      .WIDTH(NOCOPY_W),
      .DEPTH(NOCOPY_DEPTH)
  ) nocopy_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(drop_now),
      .s_ready(nocopy_space),
      .s_data ({drop_dest, drop_pos, drop_slot}),
      .m_valid(nocopy_valid),
      .m_ready(nocopy_ready && !rst),
      .m_data (nocopy_head),
      .count  (nocopy_count)
  );

  assign nocopy_dest = nocopy_head[NOCOPY_W-1:BRU_POS_W+BRU_SLOT_W];
  assign nocopy_pos  = nocopy_head[BRU_POS_W+BRU_SLOT_W-1:BRU_SLOT_W];
  assign nocopy_slot = nocopy_head[BRU_SLOT_W-1:0];

endmodule
