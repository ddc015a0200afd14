// Beat delivery proof harness for bru_mem_if_read_return.
module bru_mem_if_read_return_formal #(
    parameter PORTS        = 2,
    parameter QUEUE_WORDS  = 16,
    parameter QUEUE_FRAMES = 2,
    parameter NOCOPY_DEPTH = 4,
    parameter AXI_ID_W     = 2
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic                                         accept_valid,
    input logic [$clog2(PORTS*QUEUE_FRAMES)-1:0]        accept_context,
    input logic                                         start_valid,
    input logic [$clog2(PORTS*QUEUE_FRAMES)-1:0]        start_context,
    input logic [                                  1:0] start_bursts,
    input logic                                         emit_valid,
    input logic [                         AXI_ID_W-1:0] emit_id,
    input logic [$clog2(PORTS*QUEUE_FRAMES)-1:0]        emit_context,
    input logic [                                  8:0] emit_last_beat,
    input logic [             $clog2(QUEUE_WORDS)-1:0] emit_ram_start,
    input logic                                         emit_first,
    input logic [                                 31:0] emit_seq,
    input logic [                                  4:0] emit_dest,
    input logic [                                 13:0] emit_slot,
    input logic [                                  7:0] emit_epoch,
    input logic [                                 13:0] emit_pos,
    input logic [                                  3:0] emit_retries,
    input logic                                         ar_accepted,
    input logic [                         AXI_ID_W-1:0] ar_accepted_id,
    input logic [                         AXI_ID_W-1:0] m_axi_rid,
    input logic [                                255:0] m_axi_rdata,
    input logic [                                  1:0] m_axi_rresp,
    input logic                                         m_axi_rlast,
    input logic                                         m_axi_rvalid,
    input logic                                         skip_valid,
    input logic [$clog2(PORTS*QUEUE_FRAMES)-1:0]        skip_context,
    input logic [                                  4:0] skip_dest,
    input logic [                                 13:0] skip_pos,
    input logic [                                 13:0] skip_slot,
    input logic                                         nocopy_ready
);

  localparam IDS = 1 << AXI_ID_W;
  localparam CONTEXT_W = $clog2(PORTS * QUEUE_FRAMES);
  localparam INDEX_W = $clog2(QUEUE_FRAMES);
  localparam WORD_ADDRESS_W = $clog2(QUEUE_WORDS);
  localparam BEATS_W = 9;

  logic                      id_free_valid;
  logic [      AXI_ID_W-1:0] id_free;
  logic                      m_axi_rready;
  logic                      write_valid;
  logic                      write_desc;
  logic [               1:0] write_port;
  logic [WORD_ADDRESS_W-1:0] write_address;
  logic [       INDEX_W-1:0] write_index;
  logic [             255:0] write_data;

  // The results, no-copy and error outputs are outside this proof.
  /* verilator lint_off PINCONNECTEMPTY */
  bru_mem_if_read_return #(
      .PORTS       (PORTS),
      .QUEUE_WORDS (QUEUE_WORDS),
      .QUEUE_FRAMES(QUEUE_FRAMES),
      .NOCOPY_DEPTH(NOCOPY_DEPTH),
      .AXI_ID_W    (AXI_ID_W)
  ) read_return (
      .clk              (clk),
      .rst              (rst),
      .accept_valid     (accept_valid),
      .accept_context   (accept_context),
      .start_valid      (start_valid),
      .start_context    (start_context),
      .start_bursts     (start_bursts),
      .emit_valid       (emit_valid),
      .emit_id          (emit_id),
      .emit_context     (emit_context),
      .emit_last_beat   (emit_last_beat),
      .emit_ram_start   (emit_ram_start),
      .emit_first       (emit_first),
      .emit_seq         (emit_seq),
      .emit_dest        (emit_dest),
      .emit_slot        (emit_slot),
      .emit_epoch       (emit_epoch),
      .emit_pos         (emit_pos),
      .emit_retries     (emit_retries),
      .ar_accepted      (ar_accepted),
      .ar_accepted_id   (ar_accepted_id),
      .id_free_valid    (id_free_valid),
      .id_free          (id_free),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .write_valid      (write_valid),
      .write_desc       (write_desc),
      .write_port       (write_port),
      .write_address    (write_address),
      .write_index      (write_index),
      .write_data       (write_data),
      .done_valid       (),
      .drop_valid       (),
      .event_context    (),
      .retry_valid      (),
      .retry_context    (),
      .skip_valid       (skip_valid),
      .skip_ready       (),
      .skip_context     (skip_context),
      .skip_dest        (skip_dest),
      .skip_pos         (skip_pos),
      .skip_slot        (skip_slot),
      .nocopy_valid     (),
      .nocopy_ready     (nocopy_ready),
      .nocopy_dest      (),
      .nocopy_pos       (),
      .nocopy_slot      (),
      .nocopy_count     (),
      .m_err_read       (),
      .read_unexpected  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESET AT START
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // BURST MODEL
  // Per ID, as the issue side and the AXI slave see it: busy from its emit until the ID is
  // freed, waiting for its AR from the emit to the AR handshake, and outstanding from the
  // cycle after the AR handshake to the cycle after its RLAST beat.
  logic [           IDS-1:0] busy;
  logic [           IDS-1:0] waiting;
  logic [           IDS-1:0] open;
  logic [     CONTEXT_W-1:0] burst_context [IDS];
  logic [       BEATS_W-1:0] burst_last    [IDS];
  logic [WORD_ADDRESS_W-1:0] burst_start   [IDS];
  logic [           IDS-1:0] burst_first;
  logic [       BEATS_W-1:0] burst_count   [IDS];

  wire beat = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk) begin
    if (rst) begin
      busy    <= '0;
      waiting <= '0;
      open    <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (emit_valid && emit_id == id) begin
          busy[id]    <= 1'b1;
          waiting[id] <= 1'b1;
        end else if (id_free_valid && id_free == id) begin
          busy[id] <= 1'b0;
        end
        if (ar_accepted && ar_accepted_id == id) begin
          waiting[id] <= 1'b0;
          open[id]    <= 1'b1;
        end else if (beat && m_axi_rid == id && m_axi_rlast) begin
          open[id] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < IDS; id++) begin
      if (emit_valid && emit_id == id) begin
        burst_context[id] <= emit_context;
        burst_last[id]    <= emit_last_beat;
        burst_start[id]   <= emit_ram_start;
        burst_first[id]   <= emit_first;
        burst_count[id]   <= '0;
      end else if (beat && m_axi_rid == id && open[id] && burst_count[id] != '1) begin
        burst_count[id] <= burst_count[id] + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // A free ID is emitted, an AR is accepted only for an emitted burst, and R beats come only
  // for outstanding bursts. RLAST may come early or late and any response may be an error.
  always_comb begin
    if (started && !rst) begin
      if (emit_valid) emit_free : assume (!busy[emit_id]);
      if (ar_accepted) ar_emitted : assume (waiting[ar_accepted_id]);
      if (m_axi_rvalid) beat_outstanding : assume (open[m_axi_rid]);
    end
  end

  // DELIVERY
  // Each beat taken while RREADY is high is followed for two cycles. One that lies within its
  // burst must then be written to the reorder buffer at the burst's start plus its place in the
  // burst, for its own frame entry and with its own data, and nothing else may be written.
  logic                      expect1_valid;
  logic                      expect1_meta;
  logic [     CONTEXT_W-1:0] expect1_context;
  logic [WORD_ADDRESS_W-1:0] expect1_address;
  logic [             255:0] expect1_data;
  logic                      expect2_valid;
  logic                      expect2_meta;
  logic [     CONTEXT_W-1:0] expect2_context;
  logic [WORD_ADDRESS_W-1:0] expect2_address;
  logic [             255:0] expect2_data;

  wire [BEATS_W-1:0] beat_place = burst_count[m_axi_rid];

  always_ff @(posedge clk) begin
    if (rst) begin
      expect1_valid <= 1'b0;
      expect2_valid <= 1'b0;
    end else begin
      expect1_valid <= beat && beat_place <= burst_last[m_axi_rid];
      expect2_valid <= expect1_valid;
    end
    expect1_meta    <= burst_first[m_axi_rid] && beat_place == '0;
    expect1_context <= burst_context[m_axi_rid];
    expect1_address <= burst_start[m_axi_rid] + beat_place[WORD_ADDRESS_W-1:0];
    expect1_data    <= m_axi_rdata;
    expect2_meta    <= expect1_meta;
    expect2_context <= expect1_context;
    expect2_address <= expect1_address;
    expect2_data    <= expect1_data;
  end

  always_comb begin
    if (started && !rst) begin
      ready_high : assert (m_axi_rready);
      delivered_only_expected : assert (!write_valid || expect2_valid);
      if (expect2_valid) begin
        beat_delivered : assert (write_valid);
        beat_in_place : assert (write_address == expect2_address);
        beat_entry : assert ({write_port[CONTEXT_W-INDEX_W-1:0], write_index} == expect2_context);
        beat_kind : assert (write_desc == expect2_meta);
        if (!expect2_meta) beat_data : assert (write_data == expect2_data);
      end
    end
  end

endmodule
