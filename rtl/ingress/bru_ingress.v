// Input link of one front end: framing checks, staging, quotas, XOFF and fragment reads.
module bru_ingress #(
    parameter LINK = 0,
    parameter STAGING_PAGES = 256
) (
    clk,
    rst,
    s_link_tvalid,
    s_link_tready,
    s_link_tdata,
    s_link_tkeep,
    s_link_tlast,
    s_link_tdest,
    s_link_tuser,
    m_xoff,
    cfg_payload_size,
    cfg_skid_bytes,
    cfg_xoff_hysteresis,
    cfg_stream_we,
    cfg_stream_index,
    cfg_stream_enable,
    cfg_stream_dest,
    cfg_stream_quota,
    m_stream_held,
    m_stream_ready,
    m_stream_dest,
    m_dest_ready,
    s_cut_valid,
    s_cut_ready,
    s_cut_stream,
    m_frag_valid,
    m_frag_length,
    m_frag_first,
    m_frag_last,
    m_frag_trunc,
    m_frag_error,
    m_frag_shift,
    m_data_valid,
    m_data_ready,
    m_data,
    m_data_last,
    m_stat_event,
    m_stat_truncated,
    m_stat_disabled_beat,
    m_stat_framing_error,
    m_stat_tuser_error,
    m_err_quota_overrun,
    m_err_staging_full
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STREAMS = 16;
  localparam STREAM_W = 4;
  localparam LINK_W = BRU_STREAM_W - STREAM_W;
  localparam DESTS = 32;
  // Every stream holds the page it writes next, also while it is disabled and empty, and the
  // staging rule counts only the streams that are enabled or hold staged words. One spare page
  // per stream keeps the rule's promise that staging never fills.
  localparam PAGES = STAGING_PAGES + STREAMS;
  localparam PAGE_W = $clog2(PAGES);
  localparam PAGE_WORDS = 32;
  localparam WORD_W = 5;
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam BANK_DEPTH = PAGES * PAGE_WORDS / BANKS;
  localparam BANK_ADDR_W = PAGE_W + WORD_W - BANK_W;
  localparam OCC_W = $clog2(PAGES * PAGE_WORDS + 1);
  localparam LEN_W = PAGE_W + 9;
  localparam BYTES_W = 17;
  localparam DESC_COUNT_W = 7;
  localparam SHIFT_W = 3;
  localparam ROWS_W = BRU_LEN_W + 1 - BRU_DATA_BYTES_LOG2;
  localparam END_W = 3;
  localparam FULL_FLAGS = 3;  // full after 0, 1 or 2 writes not yet counted

  localparam [LINK_W-1:0] LINK_INDEX = LINK;

  input wire clk;
  input wire rst;
  input wire s_link_tvalid;
  output wire s_link_tready;
  input wire [BRU_LINK_W-1:0] s_link_tdata;
  input wire [BRU_LINK_BYTES-1:0] s_link_tkeep;
  input wire s_link_tlast;
  input wire [STREAM_W-1:0] s_link_tdest;
  input wire s_link_tuser;
  output wire [STREAMS-1:0] m_xoff;
  input wire [BRU_LEN_W-1:0] cfg_payload_size;
  input wire [BYTES_W-1:0] cfg_skid_bytes;
  input wire [BYTES_W-1:0] cfg_xoff_hysteresis;
  input wire cfg_stream_we;
  input wire [BRU_STREAM_W-1:0] cfg_stream_index;
  input wire cfg_stream_enable;
  input wire [BRU_DEST_W-1:0] cfg_stream_dest;
  input wire [BYTES_W-1:0] cfg_stream_quota;
  output wire [STREAMS-1:0] m_stream_held;
  output wire [STREAMS-1:0] m_stream_ready;
  output wire [STREAMS*BRU_DEST_W-1:0] m_stream_dest;
  output wire [DESTS-1:0] m_dest_ready;
  input wire s_cut_valid;
  output wire s_cut_ready;
  input wire [STREAM_W-1:0] s_cut_stream;
  output wire m_frag_valid;
  output wire [BRU_LEN_W-1:0] m_frag_length;
  output wire m_frag_first;
  output wire m_frag_last;
  output wire m_frag_trunc;
  output wire m_frag_error;
  output wire [SHIFT_W-1:0] m_frag_shift;
  output wire m_data_valid;
  input wire m_data_ready;
  output wire [BRU_DATA_W-1:0] m_data;
  output wire m_data_last;
  output wire m_stat_event;
  output wire m_stat_truncated;
  output wire m_stat_disabled_beat;
  output wire m_stat_framing_error;
  output wire m_stat_tuser_error;
  output wire m_err_quota_overrun;
  output wire m_err_staging_full;

  // STREAM ROWS OF THIS LINK
  wire row_write = cfg_stream_we && cfg_stream_index[BRU_STREAM_W-1:STREAM_W] == LINK_INDEX;
  wire [STREAM_W-1:0] row_stream = cfg_stream_index[STREAM_W-1:0];

  // INTERNAL NETS
  wire [STREAMS-1:0] stream_enable;
  wire [STREAMS*BRU_DEST_W-1:0] stream_dest;
  wire [STREAMS*FULL_FLAGS-1:0] stream_full;
  wire [STREAMS-1:0] queue_room;
  wire [STREAMS-1:0] refused_waiting;
  // Refused events entering a head, read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STREAMS-1:0] refused_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STREAMS-1:0] open_flags;
  wire [STREAMS*LEN_W-1:0] open_length;
  wire [STREAMS*BRU_LEN_W-1:0] open_payload_size;
  wire [STREAMS*BRU_DEST_W-1:0] open_dest;
  wire [STREAMS*OCC_W-1:0] written_words;
  wire [STREAMS*OCC_W-1:0] released_words;
  // Staging words per stream, read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STREAMS*OCC_W-1:0] occupancy_words;
  /* verilator lint_on UNUSEDSIGNAL */
  wire close_valid;
  wire [STREAM_W-1:0] close_stream;
  wire [LEN_W-1:0] close_length;
  wire [BRU_DEST_W-1:0] close_dest;
  wire [BRU_LEN_W-1:0] close_payload_size;
  wire close_trunc;
  wire close_error;
  wire refuse_valid;
  wire [STREAM_W-1:0] refuse_stream;
  wire [BRU_DEST_W-1:0] refuse_dest;
  wire pop_valid;
  wire [STREAM_W-1:0] pop_stream;
  wire [STREAMS*DESC_COUNT_W-1:0] closed_count;
  wire [STREAMS-1:0] head_valid;
  wire [STREAMS-1:0] head_load;
  wire [STREAMS*LEN_W-1:0] head_length;
  wire [STREAMS*BRU_DEST_W-1:0] head_dest;
  wire [STREAMS*BRU_LEN_W-1:0] head_payload_size;
  wire [STREAMS-1:0] head_trunc;
  wire [STREAMS-1:0] head_error;
  wire walk_valid;
  wire walk_room;
  wire [STREAM_W-1:0] walk_stream;
  wire [ROWS_W-1:0] walk_rows;
  wire [END_W-1:0] walk_end;
  wire page_free_valid;
  wire [PAGE_W-1:0] page_free_page;
  wire [BANKS-1:0] bank_write_enable;
  wire [BANKS*BANK_ADDR_W-1:0] bank_write_address;
  wire [BANKS*BRU_LINK_W-1:0] bank_write_data;
  wire bank_read_enable;
  wire [BANKS*BANK_ADDR_W-1:0] bank_read_address;
  wire [BANKS*BRU_LINK_W-1:0] bank_read_data;
  wire link_write_enable;
  wire [PAGE_W-1:0] link_write_address;
  wire [PAGE_W-1:0] link_write_data;
  wire link_read_enable;
  wire [PAGE_W-1:0] link_read_address;
  wire [PAGE_W-1:0] link_read_data;

  // LINK INTAKE
  bru_ingress_write #(
      .PAGES(PAGES)
  ) intake (
      .clk                 (clk),
      .rst                 (rst),
      .s_link_tvalid       (s_link_tvalid),
      .s_link_tdata        (s_link_tdata),
      .s_link_tkeep        (s_link_tkeep),
      .s_link_tlast        (s_link_tlast),
      .s_link_tdest        (s_link_tdest),
      .s_link_tuser        (s_link_tuser),
      .cfg_payload_size    (cfg_payload_size),
      .row_write           (row_write),
      .row_stream          (row_stream),
      .row_enable          (cfg_stream_enable),
      .row_dest            (cfg_stream_dest),
      .stream_full         (stream_full),
      .queue_room          (queue_room),
      .refused_waiting     (refused_waiting),
      .page_free_valid     (page_free_valid),
      .page_free_page      (page_free_page),
      .released_words      (released_words),
      .stream_enable       (stream_enable),
      .stream_dest         (stream_dest),
      .open_flags          (open_flags),
      .open_length         (open_length),
      .open_payload_size   (open_payload_size),
      .open_dest           (open_dest),
      .written_words       (written_words),
      .stream_held         (m_stream_held),
      .close_valid         (close_valid),
      .close_stream        (close_stream),
      .close_length        (close_length),
      .close_dest          (close_dest),
      .close_payload_size  (close_payload_size),
      .close_trunc         (close_trunc),
      .close_error         (close_error),
      .refuse_valid        (refuse_valid),
      .refuse_stream       (refuse_stream),
      .refuse_dest         (refuse_dest),
      .bank_write_enable   (bank_write_enable),
      .bank_write_address  (bank_write_address),
      .bank_write_data     (bank_write_data),
      .link_write_enable   (link_write_enable),
      .link_write_address  (link_write_address),
      .link_write_data     (link_write_data),
      .m_stat_event        (m_stat_event),
      .m_stat_truncated    (m_stat_truncated),
      .m_stat_disabled_beat(m_stat_disabled_beat),
      .m_stat_framing_error(m_stat_framing_error),
      .m_stat_tuser_error  (m_stat_tuser_error),
      .m_err_quota_overrun (m_err_quota_overrun),
      .m_err_staging_full  (m_err_staging_full)
  );

  // EVENT QUEUES
  bru_ingress_queue #(
      .PAGES(PAGES)
  ) events (
      .clk               (clk),
      .rst               (rst),
      .close_valid       (close_valid),
      .close_stream      (close_stream),
      .close_length      (close_length),
      .close_dest        (close_dest),
      .close_payload_size(close_payload_size),
      .close_trunc       (close_trunc),
      .close_error       (close_error),
      .refuse_valid      (refuse_valid),
      .refuse_stream     (refuse_stream),
      .refuse_dest       (refuse_dest),
      .pop_valid         (pop_valid),
      .pop_stream        (pop_stream),
      .closed_count      (closed_count),
      .queue_room        (queue_room),
      .refused_waiting   (refused_waiting),
      .refused_taken     (refused_taken),
      .head_valid        (head_valid),
      .head_load         (head_load),
      .head_length       (head_length),
      .head_dest         (head_dest),
      .head_payload_size (head_payload_size),
      .head_trunc        (head_trunc),
      .head_error        (head_error)
  );

  // QUOTA AND XOFF
  bru_ingress_xoff #(
      .PAGES(PAGES)
  ) flow (
      .clk                (clk),
      .rst                (rst),
      .cfg_skid_bytes     (cfg_skid_bytes),
      .cfg_xoff_hysteresis(cfg_xoff_hysteresis),
      .row_write          (row_write),
      .row_stream         (row_stream),
      .row_quota          (cfg_stream_quota),
      .stream_enable      (stream_enable),
      .written_words      (written_words),
      .released_words     (released_words),
      .closed_count       (closed_count),
      .occupancy          (occupancy_words),
      .stream_full        (stream_full),
      .m_xoff             (m_xoff)
  );

  // CUT STREAM REGISTER
  // The stream is taken from a register to load the splicer's shared port with one flop per
  // link in place of the ten gates that pick from it. The splicer raises s_cut_valid only on
  // a stream it already drove in the cycle before, so the register holds the port's value
  // whenever s_cut_valid is high.
  reg [STREAM_W-1:0] cut_stream_reg;

  always @(posedge clk) begin
    cut_stream_reg <= s_cut_stream;
  end

  // CUTS
  bru_ingress_cut #(
      .PAGES(PAGES)
  ) cut (
      .clk              (clk),
      .rst              (rst),
      .closed_count     (closed_count),
      .head_valid       (head_valid),
      .head_load        (head_load),
      .head_length      (head_length),
      .head_dest        (head_dest),
      .head_payload_size(head_payload_size),
      .head_trunc       (head_trunc),
      .head_error       (head_error),
      .open_flags       (open_flags),
      .open_length      (open_length),
      .open_payload_size(open_payload_size),
      .open_dest        (open_dest),
      .stream_dest      (stream_dest),
      .s_cut_valid      (s_cut_valid),
      .s_cut_ready      (s_cut_ready),
      .s_cut_stream     (cut_stream_reg),
      .walk_room        (walk_room),
      .m_stream_ready   (m_stream_ready),
      .m_stream_dest    (m_stream_dest),
      .m_dest_ready     (m_dest_ready),
      .m_frag_valid     (m_frag_valid),
      .m_frag_length    (m_frag_length),
      .m_frag_first     (m_frag_first),
      .m_frag_last      (m_frag_last),
      .m_frag_trunc     (m_frag_trunc),
      .m_frag_error     (m_frag_error),
      .m_frag_shift     (m_frag_shift),
      .pop_valid        (pop_valid),
      .pop_stream       (pop_stream),
      .walk_valid       (walk_valid),
      .walk_stream      (walk_stream),
      .walk_rows        (walk_rows),
      .walk_end         (walk_end)
  );

  // STAGING READS
  bru_ingress_read #(
      .PAGES(PAGES)
  ) reader (
      .clk              (clk),
      .rst              (rst),
      .walk_valid       (walk_valid),
      .walk_room        (walk_room),
      .walk_stream      (walk_stream),
      .walk_rows        (walk_rows),
      .walk_end         (walk_end),
      .link_read_enable (link_read_enable),
      .link_read_address(link_read_address),
      .link_read_data   (link_read_data),
      .bank_read_enable (bank_read_enable),
      .bank_read_address(bank_read_address),
      .bank_read_data   (bank_read_data),
      .m_data_valid     (m_data_valid),
      .m_data_ready     (m_data_ready),
      .m_data           (m_data),
      .m_data_last      (m_data_last),
      .page_free_valid  (page_free_valid),
      .page_free_page   (page_free_page),
      .released_words   (released_words)
  );

  // STAGING RAM
  // Word w of a page sits in bank w mod 4, so any four consecutive words take one word from
  // every bank, also across a page boundary.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : staging
      bru_ram_1r1w #(
          .WIDTH(BRU_LINK_W),
          .DEPTH(BANK_DEPTH)
      ) ram (
          .clk          (clk),
          .rst          (rst),
          .write_enable (bank_write_enable[bank]),
          .write_address(bank_write_address[bank*BANK_ADDR_W+:BANK_ADDR_W]),
          .write_data   (bank_write_data[bank*BRU_LINK_W+:BRU_LINK_W]),
          .read_enable  (bank_read_enable),
          .read_address (bank_read_address[bank*BANK_ADDR_W+:BANK_ADDR_W]),
          .read_data    (bank_read_data[bank*BRU_LINK_W+:BRU_LINK_W])
      );
    end
  endgenerate

  // PAGE LINKS
  // The links sit in macros although they are small, because in flip-flops their write data
  // and row select fan out to every one of the 272 words.
  bru_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(PAGES),
      .FORCE_MACRO(1)
  ) page_links (
      .clk          (clk),
      .rst          (rst),
      .write_enable (link_write_enable),
      .write_address(link_write_address),
      .write_data   (link_write_data),
      .read_enable  (link_read_enable),
      .read_address (link_read_address),
      .read_data    (link_read_data)
  );

  assign s_link_tready = !rst;

endmodule
