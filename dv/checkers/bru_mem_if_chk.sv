// AXI4 channel, burst, arbitration, queue, buffer and read-after-write assertions for bru_mem_if.
module bru_mem_if_chk #(
    parameter int WBUF_WORDS = 1024,
    parameter int WBUF_FRAMES = 32,
    parameter int AXI_ID_W = 4
) (
    input logic                         clk,
    input logic                         rst,
    input logic [                 39:0] cfg_dram_base,
    input logic [                  3:0] cfg_slot_size_log2,
    input logic [                 15:0] cfg_mem_read_weight,
    input logic                         s_frame_data_valid,
    input logic                         s_frame_data_ready,
    input logic                         s_frame_desc_valid,
    input logic                         s_frame_desc_ready,
    input logic [                 13:0] s_frame_desc_slot,
    input logic                         s_read_valid,
    input logic [                 13:0] s_read_slot,
    input logic [         AXI_ID_W-1:0] m_axi_awid,
    input logic [                 39:0] m_axi_awaddr,
    input logic [                  7:0] m_axi_awlen,
    input logic [                  2:0] m_axi_awsize,
    input logic [                  1:0] m_axi_awburst,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic [                255:0] m_axi_wdata,
    input logic [                 31:0] m_axi_wstrb,
    input logic                         m_axi_wlast,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic                         m_axi_bready,
    input logic [         AXI_ID_W-1:0] m_axi_arid,
    input logic [                 39:0] m_axi_araddr,
    input logic [                  7:0] m_axi_arlen,
    input logic [                  2:0] m_axi_arsize,
    input logic [                  1:0] m_axi_arburst,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic [         AXI_ID_W-1:0] m_axi_rid,
    input logic                         m_axi_rlast,
    input logic [                255:0] m_axi_rdata_seen,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready,
    input logic                         s_read_ready,
    input logic [                  3:0] m_retx_room,
    input logic [                  3:0] m_retx_desc_valid,
    input logic [                  3:0] m_retx_desc_ready,
    input logic [               1023:0] m_retx_desc,
    input logic [                  3:0] m_retx_data_valid,
    input logic [                  3:0] m_retx_data_ready,
    input logic [               1023:0] m_retx_data,
    input logic [                  3:0] m_retx_data_last,
    input logic                         m_nocopy_valid,
    input logic                         m_nocopy_ready,
    input logic [          5+14+14-1:0] m_nocopy_fields,
    input logic                         m_write_done_valid,
    input logic [                 13:0] m_write_done_slot,
    input logic                         m_write_done_nocopy,
    // no-copy reports, their return and the references they hold
    input logic                         m_nocopy_write,
    input logic                         s_nocopy_taken_valid,
    input logic [                 13:0] s_nocopy_taken_slot,
    input logic                         s_nocopy_taken_write,
    input logic                         m_read_drop_valid,
    input logic [                 13:0] m_read_drop_slot,
    input logic                         m_err_read_fail,
    input logic                         write_ended,
    input logic                         write_frame_ok,
    input logic                         write_give_up,
    input logic [                 13:0] write_result_slot,
    input logic                         read_give_up,
    input logic [                 13:0] read_give_up_slot,
    input logic                         return_push,
    input logic                         return_space,
    // write buffer
    input logic [ $clog2(WBUF_WORDS):0] write_pointer,
    input logic [ $clog2(WBUF_WORDS):0] free_pointer,
    input logic [$clog2(WBUF_FRAMES):0] frame_head,
    input logic [$clog2(WBUF_FRAMES):0] frame_tail,
    // internal queues
    input logic                         retry_push,
    input logic                         retry_space,
    input logic                         nocopy_push,
    input logic                         nocopy_space,
    input logic [                  2:0] nocopy_count,
    input logic                         record_push,
    input logic                         record_space,
    // read path
    input logic                         read_nocopy_push,
    input logic                         read_nocopy_space,
    input logic                         fresh_push,
    input logic                         fresh_space,
    input logic                         again_push,
    input logic                         again_space,
    input logic                         park_push,
    input logic                         park_space,
    // read return
    input logic                         emit_valid,
    input logic [         AXI_ID_W-1:0] emit_id,
    input logic [                  3:0] emit_context,
    input logic [                  8:0] emit_last_beat,
    input logic [                  8:0] emit_ram_start,
    input logic                         emit_first,
    input logic                         store_valid,
    input logic                         store_desc,
    input logic [                  1:0] store_port,
    input logic [                  8:0] store_address,
    input logic [                  1:0] store_index,
    input logic [                255:0] store_data
);

  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = 32;
  localparam int MAX_BURST_BEATS = 256;
  localparam int NOCOPY_DEPTH = 4;

  logic clocked = 1'b0;
  always_ff @(posedge clk) clocked <= 1'b1;

  // RESET
  reset_quiet :
  assert property (@(posedge clk) rst |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
      !m_axi_rready && !m_axi_arvalid && !s_frame_data_ready && !s_frame_desc_ready &&
      !m_nocopy_valid && !m_write_done_valid && !s_read_ready && m_retx_room == '0 &&
      m_retx_desc_valid == '0 && m_retx_data_valid == '0 && !m_read_drop_valid &&
      !m_err_read_fail)
  else $error("valid or ready output high during reset");

  // RREADY never holds off, so every read reserves its buffer space before its AR.
  read_ready_high :
  assert property (@(posedge clk) disable iff (rst) m_axi_rready)
  else $error("RREADY low outside reset");

  // ARBITRATION
  // AR is raised beside AW only once AW has waited 256 cycles for AWREADY.
  localparam int WRITE_STALL_CYCLES = 256;
  int unsigned aw_waited;

  always_ff @(posedge clk) begin
    if (rst || !m_axi_awvalid || m_axi_awready) aw_waited <= 0;
    else if (aw_waited < WRITE_STALL_CYCLES) aw_waited <= aw_waited + 1;
  end

  one_address_granted :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && m_axi_arvalid |->
      aw_waited == WRITE_STALL_CYCLES)
  else $error("AWVALID and ARVALID granted together after %0d cycles of AW", aw_waited);

  // The ARs raised beside one AW since it last stood alone for 256 cycles belong to one read
  // turn, which stays below the read quantum and the longest read burst. A change of the weight
  // restarts the deficits a cycle or two later, so a window that sees one is not checked.
  localparam int READ_BURST_BYTES_MAX = PAGE_BYTES;
  localparam int WEIGHT_SETTLE_CYCLES = 4;
  int unsigned aw_alone;
  longint unsigned beside_bytes;
  logic beside_checked;
  logic [15:0] read_weight_seen;
  int unsigned weight_steady;
  logic ar_offered;
  wire ar_new = m_axi_arvalid && !ar_offered;
  wire [8:0] ar_beats = {1'b0, m_axi_arlen} + 9'd1;
  wire weight_moved = cfg_mem_read_weight != read_weight_seen;

  always_ff @(posedge clk) begin
    ar_offered <= !rst && m_axi_arvalid && !m_axi_arready;
    read_weight_seen <= cfg_mem_read_weight;
    if (rst || weight_moved) weight_steady <= 0;
    else if (weight_steady < WEIGHT_SETTLE_CYCLES) weight_steady <= weight_steady + 1;
  end

  always_ff @(posedge clk) begin
    if (rst || !m_axi_awvalid || m_axi_awready) begin
      aw_alone       <= 0;
      beside_bytes   <= 0;
      beside_checked <= 1'b0;
    end else begin
      if (m_axi_arvalid) begin
        aw_alone <= 0;
        if (ar_new) beside_bytes <= beside_bytes + ar_beats * BEAT_BYTES;
      end else if (aw_alone < WRITE_STALL_CYCLES) begin
        aw_alone <= aw_alone + 1;
        if (aw_alone == WRITE_STALL_CYCLES - 1) begin
          beside_bytes   <= 0;
          beside_checked <= weight_steady == WEIGHT_SETTLE_CYCLES && !weight_moved;
        end
      end
      if (weight_moved) beside_checked <= 1'b0;
    end
  end

  reads_beside_one_turn :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && ar_new && beside_checked |->
      beside_bytes + ar_beats * BEAT_BYTES < cfg_mem_read_weight + READ_BURST_BYTES_MAX)
  else $error("AR of %0d beats after %0d bytes in one turn beside AW, read quantum %0d", ar_beats,
              beside_bytes, cfg_mem_read_weight);

  // BREADY is held low only while the no-copy queue is full, so every give-up has room.
  write_response_ready :
  assert property (@(posedge clk) disable iff (rst) m_axi_bready == (nocopy_count != NOCOPY_DEPTH))
  else $error("BREADY %0b with %0d no-copy reports queued", m_axi_bready, nocopy_count);

  // HANDSHAKES
  aw_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("AW dropped or changed before AWREADY");

  w_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W dropped or changed before WREADY");

  nocopy_hold :
  assert property (@(posedge clk) disable iff (rst) m_nocopy_valid && !m_nocopy_ready |=>
      m_nocopy_valid && $stable(
      m_nocopy_fields
  ))
  else $error("no-copy report dropped or changed before its ready");

  ar_hold :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("AR dropped or changed before ARREADY");

  for (genvar port = 0; port < 4; port++) begin : g_retx_hold
    retx_desc_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_retx_desc_valid[port] && !m_retx_desc_ready[port] |=>
        m_retx_desc_valid[port] && $stable(
        m_retx_desc[port*256+:256]
    ))
    else $error("retransmit descriptor of port %0d dropped or changed before its ready", port);

    retx_data_hold :
    assert property (@(posedge clk) disable iff (rst)
        m_retx_data_valid[port] && !m_retx_data_ready[port] |=>
        m_retx_data_valid[port] && $stable(
        {m_retx_data_last[port], m_retx_data[port*256+:256]}
    ))
    else $error("retransmit word of port %0d dropped or changed before its ready", port);
  end

  // BURST FORM
  aw_form :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> m_axi_awid == '0 &&
      m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awaddr[4:0] == '0)
  else
    $error(
        "AW with ID %0d, size %0d, burst %0d, address %h",
        m_axi_awid,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awaddr
    );

  aw_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("burst at %h of %0d beats crosses 4 KB", m_axi_awaddr, m_axi_awlen + 1);

  aw_length :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      int'(m_axi_awlen) + 1 <= MAX_BURST_BEATS)
  else $error("burst longer than AXI4 allows");

  ar_form :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> m_axi_arsize == 3'd5 &&
      m_axi_arburst == 2'b01 && m_axi_araddr[4:0] == '0)
  else $error("AR with size %0d, burst %0d, address %h", m_axi_arsize, m_axi_arburst, m_axi_araddr);

  ar_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("read burst at %h of %0d beats crosses 4 KB", m_axi_araddr, m_axi_arlen + 1);

  // READ IDS
  // An ID is issued again only after the RLAST of its burst.
  logic [(1<<AXI_ID_W)-1:0] id_outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      id_outstanding <= '0;
    end else begin
      automatic logic [(1<<AXI_ID_W)-1:0] next = id_outstanding;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) next[m_axi_rid] = 1'b0;
      if (m_axi_arvalid && m_axi_arready) next[m_axi_arid] = 1'b1;
      id_outstanding <= next;
    end
  end

  ar_id_free :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> !id_outstanding[m_axi_arid])
  else $error("ARID %0d issued while its burst is outstanding", m_axi_arid);

  w_strobes :
  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> m_axi_wstrb == '1)
  else $error("partial write strobes");

  // BEATS AGAINST AWLEN
  // W may run ahead of AW; bursts are matched in order.
  int aw_beats[$];
  int w_bursts[$];
  int beat_count;
  int w_burst_index;
  int aw_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_beats.delete();
      w_bursts.delete();
      beat_count <= 0;
      w_burst_index <= 0;
      aw_index <= 0;
    end else begin
      automatic int beats_now = beat_count;
      if (m_axi_awvalid && m_axi_awready) begin
        aw_beats.push_back(int'(m_axi_awlen) + 1);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        beats_now++;
        // W may be several bursts ahead of AW while reads hold the address turn
        if (aw_beats.size() > w_bursts.size()) begin
          automatic int burst_beats = aw_beats[w_bursts.size()];
          a_wlast_place :
          assert (m_axi_wlast == (beats_now == burst_beats) && beats_now <= burst_beats)
          else
            $error(
                "beat %0d of a %0d-beat burst with WLAST %0b", beats_now, burst_beats, m_axi_wlast
            );
        end
        if (m_axi_wlast) begin
          w_bursts.push_back(beats_now);
          beats_now = 0;
        end
      end
      while (aw_beats.size() > 0 && w_bursts.size() > 0) begin
        a_awlen_match :
        assert (aw_beats[0] == w_bursts[0])
        else $error("AWLEN gives %0d beats, %0d were sent", aw_beats[0], w_bursts[0]);
        void'(aw_beats.pop_front());
        void'(w_bursts.pop_front());
      end
      beat_count <= beats_now;
    end
  end

  // WRITE BUFFER
  logic [ $clog2(WBUF_WORDS):0] words_used;
  logic [$clog2(WBUF_FRAMES):0] frames_used;
  assign words_used  = write_pointer - free_pointer;
  assign frames_used = frame_head - frame_tail;

  buffer_words :
  assert property (@(posedge clk) disable iff (rst) words_used <= WBUF_WORDS)
  else $error("write buffer holds %0d words", words_used);

  buffer_frames :
  assert property (@(posedge clk) disable iff (rst) frames_used <= WBUF_FRAMES)
  else $error("write buffer holds %0d frames", frames_used);

  retry_queue_space :
  assert property (@(posedge clk) disable iff (rst) retry_push |-> retry_space)
  else $error("retry queue overflow");

  nocopy_queue_space :
  assert property (@(posedge clk) disable iff (rst) nocopy_push |-> nocopy_space)
  else $error("no-copy queue overflow");

  record_queue_space :
  assert property (@(posedge clk) disable iff (rst) record_push |-> record_space)
  else $error("burst record queue overflow");

  return_queue_space :
  assert property (@(posedge clk) disable iff (rst) return_push |-> return_space)
  else $error("returned write queue overflow");

  read_nocopy_queue_space :
  assert property (@(posedge clk) disable iff (rst) read_nocopy_push |-> read_nocopy_space)
  else $error("read no-copy queue overflow");

  fresh_queue_space :
  assert property (@(posedge clk) disable iff (rst) fresh_push |-> fresh_space)
  else $error("read issue queue overflow");

  again_queue_space :
  assert property (@(posedge clk) disable iff (rst) again_push |-> again_space)
  else $error("read retry queue overflow");

  park_queue_space :
  assert property (@(posedge clk) disable iff (rst) park_push |-> park_space)
  else $error("parked read queue overflow");

  // READS BEHIND WRITES
  // A write of a slot starts with its first payload word taken, or with its metadata word
  // offered when it has no payload, and ends with its write-done report (OKAY or given up).
  // No AR may address a slot while a write of it that started before the slot's latest read
  // was taken has not ended. A frame whose slot is not yet known is checked when its
  // metadata word is taken, against the ARs issued for that slot since the frame started.
  typedef struct {
    int unsigned slot;
    longint      start;
  } write_t;
  write_t      writes           [$];
  longint      read_taken       [int unsigned];
  longint      ar_issued        [int unsigned];
  longint      now;
  logic        frame_open;
  longint      frame_start;
  int unsigned ar_slot;
  logic        ar_behind_write;
  logic        desc_behind_read;
  int unsigned desc_slot;

  assign ar_slot   = int'((m_axi_araddr - cfg_dram_base) >> cfg_slot_size_log2);
  assign desc_slot = int'(s_frame_desc_slot);

  always_comb begin
    ar_behind_write = 1'b0;
    if (read_taken.exists(ar_slot)) begin
      foreach (writes[index]) begin
        if (writes[index].slot == ar_slot && writes[index].start < read_taken[ar_slot]) begin
          ar_behind_write = 1'b1;
        end
      end
    end
  end

  always_comb begin
    automatic longint start = frame_open ? frame_start : now;
    desc_behind_read = 1'b0;
    if (s_frame_desc_valid && s_frame_desc_ready && read_taken.exists(desc_slot)) begin
      if (ar_issued.exists(desc_slot)) begin
        desc_behind_read = read_taken[desc_slot] > start &&
            ar_issued[desc_slot] > read_taken[desc_slot];
      end
    end
  end

  // a write ends at its last response, OKAY or given up, seen a cycle later as before
  logic        ended_seen;
  logic [13:0] ended_slot;

  always_ff @(posedge clk) begin
    ended_seen <= !rst && write_ended;
    ended_slot <= write_result_slot;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      writes.delete();
      read_taken.delete();
      ar_issued.delete();
      now <= 0;
      frame_open <= 1'b0;
      frame_start <= 0;
    end else begin
      now <= now + 1;
      if (s_frame_desc_valid && s_frame_desc_ready) begin
        automatic write_t entry;
        entry.slot  = desc_slot;
        entry.start = frame_open ? frame_start : now;
        writes.push_back(entry);
        frame_open <= 1'b0;
      end else if (!frame_open && (s_frame_data_valid && s_frame_data_ready || s_frame_desc_valid))
      begin
        frame_open  <= 1'b1;
        frame_start <= now;
      end
      if (ended_seen) begin
        automatic int found = -1;
        foreach (writes[index]) begin
          if (found < 0 && writes[index].slot == int'(ended_slot)) found = index;
        end
        if (found >= 0) writes.delete(found);
      end
      if (s_read_valid && s_read_ready) read_taken[int'(s_read_slot)] = now;
      if (m_axi_arvalid) ar_issued[ar_slot] = now;
    end
  end

  read_after_write :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> !ar_behind_write)
  else $error("AR for slot %0d while an earlier write of it has not ended", ar_slot);

  // READ BEATS
  // Every beat taken for an outstanding burst that lies within the burst is written to the
  // retransmit queue two cycles later, at the burst's RAM start plus its place in the burst,
  // for its own entry and with its own data, and no other beat is written. The formal proof
  // mem_if_read_return shows the same at a small size.
  localparam int IDS = 1 << AXI_ID_W;
  logic [IDS-1:0] burst_open;
  logic [    3:0] burst_context [IDS];
  logic [    8:0] burst_last    [IDS];
  logic [    8:0] burst_start   [IDS];
  logic [IDS-1:0] burst_first;
  logic [    8:0] burst_count   [IDS];
  logic           expect1_valid;
  logic           expect1_meta;
  logic [    3:0] expect1_context;
  logic [    8:0] expect1_address;
  logic [  255:0] expect1_data;
  logic           expect2_valid;
  logic           expect2_meta;
  logic [    3:0] expect2_context;
  logic [    8:0] expect2_address;
  logic [  255:0] expect2_data;
  logic [    8:0] beat_place;
  logic           r_beat;

  assign r_beat     = m_axi_rvalid && m_axi_rready;
  assign beat_place = burst_count[m_axi_rid];

  always_ff @(posedge clk) begin
    if (rst) begin
      burst_open    <= '0;
      expect1_valid <= 1'b0;
      expect2_valid <= 1'b0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == id) burst_open[id] <= 1'b1;
        else if (r_beat && m_axi_rid == id && m_axi_rlast) burst_open[id] <= 1'b0;
      end
      expect1_valid <= r_beat && burst_open[m_axi_rid] && beat_place <= burst_last[m_axi_rid];
      expect2_valid <= expect1_valid;
    end
    for (int id = 0; id < IDS; id++) begin
      if (emit_valid && emit_id == id) begin
        burst_context[id] <= emit_context;
        burst_last[id]    <= emit_last_beat;
        burst_start[id]   <= emit_ram_start;
        burst_first[id]   <= emit_first;
        burst_count[id]   <= '0;
      end else if (r_beat && m_axi_rid == id && burst_open[id] && burst_count[id] != '1) begin
        burst_count[id] <= burst_count[id] + 9'd1;
      end
    end
    expect1_meta    <= burst_first[m_axi_rid] && beat_place == '0;
    expect1_context <= burst_context[m_axi_rid];
    expect1_address <= burst_start[m_axi_rid] + beat_place;
    expect1_data    <= m_axi_rdata_seen;
    expect2_meta    <= expect1_meta;
    expect2_context <= expect1_context;
    expect2_address <= expect1_address;
    expect2_data    <= expect1_data;
  end

  read_beat_delivered :
  assert property (@(posedge clk) disable iff (rst) expect2_valid |-> store_valid &&
      store_address == expect2_address && {store_port, store_index} == expect2_context &&
      store_desc == expect2_meta && (expect2_meta || store_data == expect2_data))
  else $error("R beat for queue word %0d not delivered there", expect2_address);

  read_beat_expected :
  assert property (@(posedge clk) disable iff (rst) store_valid |-> expect2_valid)
  else $error("queue word %0d written with no beat of an outstanding burst", store_address);

  // SLOTS WITHOUT A COPY
  // A slot whose latest write was given up is never read until a new frame of it is taken. The
  // slot is marked at the give-up, not at the later return of its report.
  logic given_up[int unsigned];
  logic ar_given_up;

  assign ar_given_up = given_up.exists(ar_slot);

  always_ff @(posedge clk) begin
    if (rst) begin
      given_up.delete();
    end else begin
      if (write_give_up) given_up[int'(write_result_slot)] = 1'b1;
      if (s_frame_desc_valid && s_frame_desc_ready) given_up.delete(desc_slot);
    end
  end

  no_read_of_lost_slot :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> !ar_given_up)
  else $error("AR for slot %0d, whose write was given up", ar_slot);

  read_before_slot_known :
  assert property (@(posedge clk) disable iff (rst) !desc_behind_read)
  else $error("AR for slot %0d issued before the earlier write of it was recorded", desc_slot);

  // NO-COPY REPORTS AND THEIR RETURN
  // Each write or read given up is reported once with its kind, and its reference is dropped
  // once, only after the tracker has returned the report: a read on m_read_drop in the cycle
  // after its return, a write as a completion with the no-copy flag. Counts are kept per kind
  // and slot.
  localparam int RETURN_DEPTH = 8;
  // Given-up writes between the give-up and their completion: the returned-write queue and
  // the reports ahead of it, and the completion register.
  localparam int WRITES_OUTSTANDING_MAX = RETURN_DEPTH + 1;
  // OKAY completions of the 32 buffered frames can come back to back, and later ones at most
  // every second cycle, because AW issues at most every second cycle. A returned write waits
  // far less than this bound.
  localparam int RETURN_WAIT_BOUND = 256;

  int          unreported          [int];  // keyed by kind * 16384 + slot
  int          unreturned          [int];
  int          undropped           [int];
  logic        report_error;
  logic        return_error;
  logic        drop_error;
  logic [13:0] error_slot;
  int          writes_outstanding;
  longint      return_times        [$];
  longint      oldest_return_wait;

  always_ff @(posedge clk) begin
    report_error <= 1'b0;
    return_error <= 1'b0;
    drop_error   <= 1'b0;
    if (rst) begin
      unreported.delete();
      unreturned.delete();
      undropped.delete();
      writes_outstanding <= 0;
      return_times.delete();
      oldest_return_wait <= 0;
    end else begin
      automatic int outstanding = writes_outstanding;
      // the reference drops of this cycle, before the returns that they follow
      if (m_read_drop_valid) begin
        automatic int key = int'(m_read_drop_slot);
        if (!undropped.exists(key)) begin
          drop_error <= 1'b1;
          error_slot <= m_read_drop_slot;
        end else begin
          undropped[key]--;
          if (undropped[key] == 0) undropped.delete(key);
        end
      end
      if (m_write_done_valid && m_write_done_nocopy) begin
        automatic int key = 16384 + int'(m_write_done_slot);
        if (!undropped.exists(key)) begin
          drop_error <= 1'b1;
          error_slot <= m_write_done_slot;
        end else begin
          undropped[key]--;
          if (undropped[key] == 0) undropped.delete(key);
          outstanding--;
          if (return_times.size() != 0) void'(return_times.pop_front());
        end
      end
      if (s_nocopy_taken_valid) begin
        automatic int key = (s_nocopy_taken_write ? 16384 : 0) + int'(s_nocopy_taken_slot);
        if (!unreturned.exists(key)) begin
          return_error <= 1'b1;
          error_slot   <= s_nocopy_taken_slot;
        end else begin
          unreturned[key]--;
          if (unreturned[key] == 0) unreturned.delete(key);
          undropped[key] = undropped.exists(key) ? undropped[key] + 1 : 1;
          if (s_nocopy_taken_write) return_times.push_back(now);
        end
      end
      if (m_nocopy_valid && m_nocopy_ready) begin
        automatic int key = (m_nocopy_write ? 16384 : 0) + int'(m_nocopy_fields[13:0]);
        if (!unreported.exists(key)) begin
          report_error <= 1'b1;
          error_slot   <= m_nocopy_fields[13:0];
        end else begin
          unreported[key]--;
          if (unreported[key] == 0) unreported.delete(key);
          unreturned[key] = unreturned.exists(key) ? unreturned[key] + 1 : 1;
        end
      end
      if (write_give_up) begin
        automatic int key = 16384 + int'(write_result_slot);
        unreported[key] = unreported.exists(key) ? unreported[key] + 1 : 1;
        outstanding++;
      end
      if (read_give_up) begin
        automatic int key = int'(read_give_up_slot);
        unreported[key] = unreported.exists(key) ? unreported[key] + 1 : 1;
      end
      writes_outstanding <= outstanding;
      oldest_return_wait <= (return_times.size() != 0) ? now - return_times[0] : 0;
    end
  end

  nocopy_report_given_up :
  assert property (@(posedge clk) disable iff (rst) !report_error)
  else $error("no-copy report for slot %0d of a kind not given up", error_slot);

  nocopy_return_reported :
  assert property (@(posedge clk) disable iff (rst) !return_error)
  else $error("no-copy return for slot %0d that was not reported", error_slot);

  reference_drop_after_return :
  assert property (@(posedge clk) disable iff (rst) !drop_error)
  else $error("reference of slot %0d dropped without a returned report", error_slot);

  read_drop_follows_return :
  assert property (@(posedge clk) disable iff (rst)
      s_nocopy_taken_valid && !s_nocopy_taken_write |=> m_read_drop_valid &&
      m_read_drop_slot == $past(
      s_nocopy_taken_slot
  ))
  else $error("returned read not dropped in the next cycle");

  read_drop_needs_return :
  assert property (@(posedge clk) disable iff (rst)
      clocked && !$past(rst) && m_read_drop_valid |-> $past(
      s_nocopy_taken_valid && !s_nocopy_taken_write
  ))
  else $error("read reference of slot %0d dropped without a return", m_read_drop_slot);

  // Every OKAY completion leaves in the next cycle, so none is lost to a returned write.
  okay_completion_sent :
  assert property (@(posedge clk) disable iff (rst)
      write_frame_ok |=> m_write_done_valid && !m_write_done_nocopy &&
      m_write_done_slot == $past(
      write_result_slot
  ))
  else $error("OKAY completion of slot %0d not sent", $past(write_result_slot));

  okay_completion_needs_response :
  assert property (@(posedge clk) disable iff (rst)
      clocked && !$past(rst) && m_write_done_valid && !m_write_done_nocopy |-> $past(
      write_frame_ok
  ))
  else $error("OKAY completion of slot %0d without its response", m_write_done_slot);

  writes_given_up_bound :
  assert property (@(posedge clk) disable iff (rst) writes_outstanding <= WRITES_OUTSTANDING_MAX)
  else $error("%0d given-up writes not yet completed", writes_outstanding);

  returned_write_wait :
  assert property (@(posedge clk) disable iff (rst) oldest_return_wait < RETURN_WAIT_BOUND)
  else $error("returned write waited %0d cycles for its completion", oldest_return_wait);

  // The read fail event still pulses at the give-up, a cycle after it.
  read_fail_at_give_up :
  assert property (@(posedge clk) disable iff (rst) read_give_up |=> m_err_read_fail)
  else $error("read given up without the read fail event");

  read_fail_needs_give_up :
  assert property (@(posedge clk) disable iff (rst)
      clocked && !$past(rst) && m_err_read_fail |-> $past(
      read_give_up
  ))
  else $error("read fail event without a give-up");

endmodule
