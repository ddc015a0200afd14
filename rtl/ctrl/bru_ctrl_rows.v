// Shadow and active copies of the port, stream and destination rows.
module bru_ctrl_rows #(
    parameter NUM_DESTS = 32
) (
    clk,
    rst,
    write_valid,
    write_kind,
    write_index,
    write_word,
    write_data,
    read_valid,
    read_kind,
    read_index,
    read_word,
    read_done,
    read_data,
    port_rows,
    stream_read_valid,
    stream_read_index,
    stream_read_data,
    dest_read_valid,
    dest_read_index,
    dest_read_quad,
    dest_read_data,
    swap_valid,
    swap_index,
    swap_data,
    active_dest_read_valid,
    active_dest_read_index,
    active_dest_read_data,
    active_dest_write_valid,
    active_dest_write_index,
    active_dest_write_data
);

  `include "bru_regs.vh"

  // PARAMETERS
  localparam WORD_W = 32;
  localparam KIND_W = BRU_COMMIT_KIND_W;
  localparam INDEX_W = 6;
  localparam SLOT_W = 4;  // word slot of a row
  localparam PORTS = BRU_PORT_COUNT;
  localparam PORT_WORDS = (BRU_PORT_IP_OFFSET >> 2) + 1;
  localparam STREAMS = BRU_STREAM_COUNT;
  localparam STREAM_WORDS = (BRU_STREAM_QUOTA_OFFSET >> 2) + 1;
  localparam DEST_WORDS = (BRU_DEST_INTAKE_OFFSET >> 2) + 1;
  localparam BANKS = 4;  // destination words are banked by their two low bits
  localparam QUADS = 4;
  localparam QUAD_W = 2;
  localparam PORT_INDEX_W = 2;
  localparam DEST_INDEX_W = (NUM_DESTS > 1) ? $clog2(NUM_DESTS) : 1;
  localparam STREAM_INDEX_W = $clog2(STREAMS);
  localparam DEST_ROW_W = DEST_WORDS * WORD_W;

  // WORD POSITIONS
  localparam [SLOT_W-1:0] PORT_CTRL_WORD = BRU_PORT_CTRL_OFFSET[5:2];
  localparam [SLOT_W-1:0] PORT_MAC_LO_WORD = BRU_PORT_MAC_LO_OFFSET[5:2];
  localparam [SLOT_W-1:0] PORT_MAC_HI_WORD = BRU_PORT_MAC_HI_OFFSET[5:2];
  localparam [SLOT_W-1:0] STREAM_CTRL_WORD = {2'b00, BRU_STREAM_CTRL_OFFSET[3:2]};
  localparam [SLOT_W-1:0] DEST_CTRL_WORD = BRU_DEST_CTRL_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_SERVER_IP_WORD = BRU_DEST_SERVER_IP_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_SERVER_MAC_LO_WORD = BRU_DEST_SERVER_MAC_LO_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_SERVER_MAC_HI_WORD = BRU_DEST_SERVER_MAC_HI_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_STANDBY_IP_WORD = BRU_DEST_STANDBY_IP_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_STANDBY_MAC_LO_WORD = BRU_DEST_STANDBY_MAC_LO_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_STANDBY_MAC_HI_WORD = BRU_DEST_STANDBY_MAC_HI_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_REGION_WORD = BRU_DEST_REGION_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_WINDOW_WORD = BRU_DEST_WINDOW_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_START_SEQ_WORD = BRU_DEST_START_SEQ_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_RTO_WORD = BRU_DEST_RTO_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_WEIGHT_WORD = BRU_DEST_WEIGHT_OFFSET[5:2];
  localparam [SLOT_W-1:0] DEST_INTAKE_WORD = BRU_DEST_INTAKE_OFFSET[5:2];

  // PORTS
  input wire clk;
  input wire rst;
  input wire write_valid;
  input wire [KIND_W-1:0] write_kind;
  input wire [INDEX_W-1:0] write_index;
  input wire [SLOT_W-1:0] write_word;
  input wire [WORD_W-1:0] write_data;
  input wire read_valid;
  input wire [KIND_W-1:0] read_kind;
  input wire [INDEX_W-1:0] read_index;
  input wire [SLOT_W-1:0] read_word;
  output wire read_done;
  output wire [WORD_W-1:0] read_data;
  output wire [PORTS*PORT_WORDS*WORD_W-1:0] port_rows;
  input wire stream_read_valid;
  input wire [STREAM_INDEX_W-1:0] stream_read_index;
  output wire [STREAM_WORDS*WORD_W-1:0] stream_read_data;
  input wire dest_read_valid;
  input wire [DEST_INDEX_W-1:0] dest_read_index;
  input wire [QUAD_W-1:0] dest_read_quad;
  output wire [BANKS*WORD_W-1:0] dest_read_data;
  input wire swap_valid;
  input wire [DEST_INDEX_W-1:0] swap_index;
  input wire [BANKS*WORD_W-1:0] swap_data;
  input wire active_dest_read_valid;
  input wire [DEST_INDEX_W-1:0] active_dest_read_index;
  output wire [DEST_ROW_W-1:0] active_dest_read_data;
  input wire active_dest_write_valid;
  input wire [DEST_INDEX_W-1:0] active_dest_write_index;
  input wire [DEST_ROW_W-1:0] active_dest_write_data;

  // WRITABLE BITS AND RESET VALUES
  function [WORD_W-1:0] port_mask;
    input [SLOT_W-1:0] word;
    begin
      case (word)
        PORT_CTRL_WORD:
        port_mask = BRU_PORT_CTRL_ENABLE_MASK | BRU_PORT_CTRL_RATE_25G_MASK |
            BRU_PORT_CTRL_RETX_SHARE_MASK;
        PORT_MAC_LO_WORD: port_mask = BRU_PORT_MAC_LO_MAC_MASK;
        PORT_MAC_HI_WORD: port_mask = BRU_PORT_MAC_HI_MAC_MASK;
        default: port_mask = BRU_PORT_IP_ADDR_MASK;
      endcase
    end
  endfunction

  function [WORD_W-1:0] port_reset;
    input [SLOT_W-1:0] word;
    begin
      case (word)
        PORT_CTRL_WORD: port_reset = BRU_PORT_CTRL_RESET;
        PORT_MAC_LO_WORD: port_reset = BRU_PORT_MAC_LO_RESET;
        PORT_MAC_HI_WORD: port_reset = BRU_PORT_MAC_HI_RESET;
        default: port_reset = BRU_PORT_IP_RESET;
      endcase
    end
  endfunction

  function [WORD_W-1:0] stream_mask;
    input [SLOT_W-1:0] word;
    begin
      if (word == STREAM_CTRL_WORD) begin
        stream_mask = BRU_STREAM_CTRL_ENABLE_MASK | BRU_STREAM_CTRL_DEST_MASK;
      end else begin
        stream_mask = BRU_STREAM_QUOTA_BYTES_MASK;
      end
    end
  endfunction

  function [WORD_W-1:0] stream_reset;
    input [SLOT_W-1:0] word;
    begin
      if (word == STREAM_CTRL_WORD) begin
        stream_reset = BRU_STREAM_CTRL_RESET;
      end else begin
        stream_reset = BRU_STREAM_QUOTA_RESET;
      end
    end
  endfunction

  function [WORD_W-1:0] dest_mask;
    input [SLOT_W-1:0] word;
    begin
      case (word)
        DEST_CTRL_WORD:
        dest_mask = BRU_DEST_CTRL_ENABLE_MASK | BRU_DEST_CTRL_STANDBY_VALID_MASK |
            BRU_DEST_CTRL_PORT_MASK | BRU_DEST_CTRL_RETRY_LIMIT_MASK |
            BRU_DEST_CTRL_BACKOFF_CAP_MASK | BRU_DEST_CTRL_EPOCH_MASK;
        DEST_SERVER_MAC_HI_WORD:
        dest_mask = BRU_DEST_SERVER_MAC_HI_MAC_MASK | BRU_DEST_SERVER_MAC_HI_UDP_PORT_MASK;
        DEST_STANDBY_MAC_HI_WORD:
        dest_mask = BRU_DEST_STANDBY_MAC_HI_MAC_MASK | BRU_DEST_STANDBY_MAC_HI_RETX_RATE_MASK;
        DEST_REGION_WORD: dest_mask = BRU_DEST_REGION_BASE_MASK | BRU_DEST_REGION_LOG2_MASK;
        DEST_WINDOW_WORD: dest_mask = BRU_DEST_WINDOW_LIMIT_MASK | BRU_DEST_WINDOW_QUOTA_MASK;
        DEST_RTO_WORD: dest_mask = BRU_DEST_RTO_MIN_MASK | BRU_DEST_RTO_MAX_MASK;
        DEST_WEIGHT_WORD:
        dest_mask = BRU_DEST_WEIGHT_WEIGHT_MASK | BRU_DEST_WEIGHT_LOSS_BACKOFF_MASK |
            BRU_DEST_WEIGHT_LOSS_DEAD_MASK;
        DEST_INTAKE_WORD: dest_mask = BRU_DEST_INTAKE_RATE_MASK | BRU_DEST_INTAKE_BURST_MASK;
        default: dest_mask = {WORD_W{1'b1}};
      endcase
    end
  endfunction

  function [WORD_W-1:0] dest_reset;
    input [SLOT_W-1:0] word;
    begin
      case (word)
        DEST_CTRL_WORD: dest_reset = BRU_DEST_CTRL_RESET;
        DEST_SERVER_IP_WORD: dest_reset = BRU_DEST_SERVER_IP_RESET;
        DEST_SERVER_MAC_LO_WORD: dest_reset = BRU_DEST_SERVER_MAC_LO_RESET;
        DEST_SERVER_MAC_HI_WORD: dest_reset = BRU_DEST_SERVER_MAC_HI_RESET;
        DEST_STANDBY_IP_WORD: dest_reset = BRU_DEST_STANDBY_IP_RESET;
        DEST_STANDBY_MAC_LO_WORD: dest_reset = BRU_DEST_STANDBY_MAC_LO_RESET;
        DEST_STANDBY_MAC_HI_WORD: dest_reset = BRU_DEST_STANDBY_MAC_HI_RESET;
        DEST_REGION_WORD: dest_reset = BRU_DEST_REGION_RESET;
        DEST_WINDOW_WORD: dest_reset = BRU_DEST_WINDOW_RESET;
        DEST_START_SEQ_WORD: dest_reset = BRU_DEST_START_SEQ_RESET;
        DEST_RTO_WORD: dest_reset = BRU_DEST_RTO_RESET;
        DEST_WEIGHT_WORD: dest_reset = BRU_DEST_WEIGHT_RESET;
        DEST_INTAKE_WORD: dest_reset = BRU_DEST_INTAKE_RESET;
        default: dest_reset = {WORD_W{1'b0}};
      endcase
    end
  endfunction

  // REQUEST DECODE
  wire write_port = write_valid && write_kind == BRU_COMMIT_KIND_PORT;
  wire write_stream = write_valid && write_kind == BRU_COMMIT_KIND_STREAM;
  wire write_dest = write_valid && write_kind == BRU_COMMIT_KIND_DEST;
  wire [DEST_INDEX_W-1:0] write_dest_index = write_index[DEST_INDEX_W-1:0];
  wire [STREAM_INDEX_W-1:0] write_stream_index = write_index[STREAM_INDEX_W-1:0];

  // PORT SHADOW ROWS
  reg [PORTS*PORT_WORDS*WORD_W-1:0] port_rows_reg;
  integer port_row;
  integer port_slot;

  always @(posedge clk) begin
    if (rst) begin
      for (port_row = 0; port_row < PORTS; port_row = port_row + 1) begin
        for (port_slot = 0; port_slot < PORT_WORDS; port_slot = port_slot + 1) begin
          port_rows_reg[(port_row*PORT_WORDS+port_slot)*WORD_W+:WORD_W] <=
              port_reset(port_slot[SLOT_W-1:0]);
        end
      end
    end else if (write_port) begin
      port_rows_reg[{write_index[PORT_INDEX_W-1:0], write_word[QUAD_W-1:0]}*WORD_W+:WORD_W] <=
          write_data & port_mask(write_word);
    end
  end

  // READ PORT SHARING
  // Engine reads take the RAM read ports first, so a register read waits while a
  // commit or a failover reads its row. No register write is taken then, so a
  // delayed read never sees a write that was accepted after it.
  reg read_pending_reg;
  reg [KIND_W-1:0] read_kind_reg;
  reg [INDEX_W-1:0] read_index_reg;
  reg [SLOT_W-1:0] read_word_reg;

  wire read_request = read_valid || read_pending_reg;
  wire [KIND_W-1:0] request_kind = read_valid ? read_kind : read_kind_reg;
  wire [INDEX_W-1:0] request_index = read_valid ? read_index : read_index_reg;
  wire [SLOT_W-1:0] request_word = read_valid ? read_word : read_word_reg;
  wire request_busy = (request_kind == BRU_COMMIT_KIND_STREAM && stream_read_valid) ||
      (request_kind == BRU_COMMIT_KIND_DEST && dest_read_valid);
  wire read_issue = read_request && !request_busy;

  always @(posedge clk) begin
    if (rst) begin
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= read_request && request_busy;
    end
  end

  always @(posedge clk) begin
    if (read_valid) begin
      read_kind_reg  <= read_kind;
      read_index_reg <= read_index;
      read_word_reg  <= read_word;
    end
  end

  // STREAM SHADOW ROWS
  // One bank per word, so a commit reads the whole row in one cycle.
  reg [STREAMS*STREAM_WORDS-1:0] stream_valid_reg;
  wire [STREAM_WORDS*WORD_W-1:0] stream_ram_data;
  reg [STREAM_WORDS-1:0] stream_bank_valid_reg;
  reg stream_read_register_reg;
  reg stream_read_word_reg;
  wire register_stream = read_issue && request_kind == BRU_COMMIT_KIND_STREAM;
  wire [      STREAM_INDEX_W-1:0] stream_address = stream_read_valid ? stream_read_index :
      request_index[STREAM_INDEX_W-1:0];
  integer stream_slot;
  integer stream_bank_index;

  genvar bank;
  generate
    for (bank = 0; bank < STREAM_WORDS; bank = bank + 1) begin : stream_bank
      bru_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(STREAMS)
      ) ram (
          .clk          (clk),
          .rst          (rst),
          .write_enable (write_stream && write_word == bank),
          .write_address(write_stream_index),
          .write_data   (write_data & stream_mask(bank)),
          .read_enable  (stream_read_valid || (register_stream && request_word == bank)),
          .read_address (stream_address),
          .read_data    (stream_ram_data[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      stream_valid_reg <= {STREAMS * STREAM_WORDS{1'b0}};
    end else if (write_stream) begin
      stream_valid_reg[{write_stream_index, write_word[0]}] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    for (
        stream_bank_index = 0;
        stream_bank_index < STREAM_WORDS;
        stream_bank_index = stream_bank_index + 1
    ) begin
      stream_bank_valid_reg[stream_bank_index] <= stream_valid_reg[stream_address*STREAM_WORDS+
          stream_bank_index];
    end
    stream_read_word_reg <= request_word[0];
  end

  always @(posedge clk) begin
    if (rst) begin
      stream_read_register_reg <= 1'b0;
    end else begin
      stream_read_register_reg <= register_stream;
    end
  end

  reg [STREAM_WORDS*WORD_W-1:0] stream_row;

  always @* begin
    for (stream_slot = 0; stream_slot < STREAM_WORDS; stream_slot = stream_slot + 1) begin
      stream_row[stream_slot*WORD_W+:WORD_W] = stream_bank_valid_reg[stream_slot] ?
          stream_ram_data[stream_slot*WORD_W+:WORD_W] : stream_reset(stream_slot[SLOT_W-1:0]);
    end
  end

  assign stream_read_data = stream_row;

  // DESTINATION SHADOW ROWS
  // Word w of a row sits in bank w % 4 at row quad w / 4, so a commit reads four
  // words per cycle and a failover rewrites the four words of quad 0 at once.
  wire [NUM_DESTS*QUADS*BANKS-1:0] dest_valid;
  wire [BANKS*WORD_W-1:0] dest_ram_data;
  reg [BANKS-1:0] dest_bank_valid_reg;
  reg [QUAD_W-1:0] dest_quad_reg;
  reg dest_read_register_reg;
  reg [QUAD_W-1:0] dest_read_word_reg;
  wire register_dest = read_issue && request_kind == BRU_COMMIT_KIND_DEST;
  wire [        DEST_INDEX_W-1:0] dest_address_index = dest_read_valid ? dest_read_index :
      request_index[DEST_INDEX_W-1:0];
  wire [              QUAD_W-1:0] dest_address_quad = dest_read_valid ? dest_read_quad :
      request_word[SLOT_W-1:QUAD_W];
  wire [DEST_INDEX_W+QUAD_W-1:0] dest_address = {dest_address_index, dest_address_quad};
  wire [ DEST_INDEX_W+QUAD_W-1:0] dest_write_address = swap_valid ? {swap_index, {QUAD_W{1'b0}}} :
      {write_dest_index, write_word[SLOT_W-1:QUAD_W]};
  integer dest_slot;
  integer dest_bank_index;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : dest_bank
      wire bank_write = swap_valid || (write_dest && write_word[QUAD_W-1:0] == bank);
      wire [WORD_W-1:0] bank_data = swap_valid ? swap_data[bank*WORD_W+:WORD_W] :
          write_data & dest_mask(
          write_word
      );

      bru_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(NUM_DESTS * QUADS)
      ) ram (
          .clk          (clk),
          .rst          (rst),
          .write_enable (bank_write),
          .write_address(dest_write_address),
          .write_data   (bank_data),
          .read_enable  (dest_read_valid || (register_dest && request_word[QUAD_W-1:0] == bank)),
          .read_address (dest_address),
          .read_data    (dest_ram_data[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Valid bits exist only for stored words; the rest read as never written.
  genvar dest_row;
  generate
    for (dest_row = 0; dest_row < NUM_DESTS; dest_row = dest_row + 1) begin : dest_word_valid
      for (bank = 0; bank < QUADS * BANKS; bank = bank + 1) begin : word
        if (bank < DEST_WORDS) begin : stored
          reg  valid_reg;
          wire swap_hit = swap_valid && swap_index == dest_row && bank < BANKS;
          wire write_hit = write_dest && write_dest_index == dest_row && write_word == bank;

          always @(posedge clk) begin
            if (rst) begin
              valid_reg <= 1'b0;
            end else if (swap_hit || write_hit) begin
              valid_reg <= 1'b1;
            end
          end

          assign dest_valid[dest_row*QUADS*BANKS+bank] = valid_reg;
        end else begin : unused
          assign dest_valid[dest_row*QUADS*BANKS+bank] = 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    for (dest_bank_index = 0; dest_bank_index < BANKS; dest_bank_index = dest_bank_index + 1) begin
      dest_bank_valid_reg[dest_bank_index] <= dest_valid[dest_address*BANKS+dest_bank_index];
    end
    dest_quad_reg      <= dest_address_quad;
    dest_read_word_reg <= request_word[QUAD_W-1:0];
  end

  always @(posedge clk) begin
    if (rst) begin
      dest_read_register_reg <= 1'b0;
    end else begin
      dest_read_register_reg <= register_dest;
    end
  end

  reg [BANKS*WORD_W-1:0] dest_quad_words;
  wire [QUADS*BANKS*WORD_W-1:0] dest_reset_words;
  genvar reset_word;

  // Continuous assigns, because an always block with only constant inputs never runs in an
  // event-driven simulator and would leave the reset words unknown there.
  generate
    for (
        reset_word = 0; reset_word < QUADS * BANKS; reset_word = reset_word + 1
    ) begin : g_reset_word
      localparam [SLOT_W-1:0] RESET_SLOT = reset_word;
      assign dest_reset_words[reset_word*WORD_W+:WORD_W] = dest_reset(RESET_SLOT);
    end
  endgenerate

  always @* begin
    for (dest_slot = 0; dest_slot < BANKS; dest_slot = dest_slot + 1) begin
      dest_quad_words[dest_slot*WORD_W+:WORD_W] = dest_bank_valid_reg[dest_slot] ?
          dest_ram_data[dest_slot*WORD_W+:WORD_W] :
          dest_reset_words[{dest_quad_reg, dest_slot[QUAD_W-1:0]}*WORD_W+:WORD_W];
    end
  end

  assign dest_read_data = dest_quad_words;

  // REGISTER READ RESULT
  reg port_read_reg;
  reg [WORD_W-1:0] port_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      port_read_reg <= 1'b0;
    end else begin
      port_read_reg <= read_issue && request_kind == BRU_COMMIT_KIND_PORT;
    end
  end

  always @(posedge clk) begin
    port_word_reg <= port_rows_reg[{request_index[PORT_INDEX_W-1:0], request_word[QUAD_W-1:0]}*
        WORD_W+:WORD_W];
  end

  assign read_done = port_read_reg || stream_read_register_reg || dest_read_register_reg;
  assign read_data = port_read_reg ? port_word_reg :
      stream_read_register_reg ? stream_row[stream_read_word_reg*WORD_W+:WORD_W] :
      dest_quad_words[dest_read_word_reg*WORD_W+:WORD_W];

  assign port_rows = port_rows_reg;

  // ACTIVE DESTINATION ROWS
  reg [NUM_DESTS-1:0] active_dest_valid_reg;
  reg active_dest_bank_valid_reg;
  wire [DEST_ROW_W-1:0] active_dest_ram_data;
  bru_ram_1r1w #(
      .WIDTH(DEST_ROW_W),
      .DEPTH(NUM_DESTS)
  ) active_dest_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (active_dest_write_valid),
      .write_address(active_dest_write_index),
      .write_data   (active_dest_write_data),
      .read_enable  (active_dest_read_valid),
      .read_address (active_dest_read_index),
      .read_data    (active_dest_ram_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      active_dest_valid_reg <= {NUM_DESTS{1'b0}};
    end else if (active_dest_write_valid) begin
      active_dest_valid_reg[active_dest_write_index] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    active_dest_bank_valid_reg <= active_dest_valid_reg[active_dest_read_index];
  end

  assign active_dest_read_data = active_dest_bank_valid_reg ? active_dest_ram_data :
      dest_reset_words[DEST_ROW_W-1:0];

endmodule
