// Port handshake and reset checks of bru_top.

package bru_chk_pkg;
  int unsigned failures = 0;
  string first_failure = "";
  time first_time = 0;

  function automatic void fail(string msg);
    if (failures == 0) begin
      first_failure = msg;
      first_time = $time;
    end
    failures++;
    if (failures <= 20) $display("[%0t] ASSERTION %s", $time, msg);
  endfunction
endpackage

module bru_top_chk (
    input logic         clk,
    input logic         rst,
    input logic [  3:0] s_link_tvalid,
    input logic [  3:0] s_link_tready,
    input logic [255:0] s_link_tdata,
    input logic [ 31:0] s_link_tkeep,
    input logic [  3:0] s_link_tlast,
    input logic [ 15:0] s_link_tdest,
    input logic [  3:0] s_link_tuser,
    input logic [ 63:0] m_xoff,
    input logic [  3:0] m_mac_tx_tvalid,
    input logic [  3:0] m_mac_tx_tready,
    input logic [255:0] m_mac_tx_tdata,
    input logic [ 31:0] m_mac_tx_tkeep,
    input logic [  3:0] m_mac_tx_tlast,
    input logic [  3:0] s_mac_rx_tvalid,
    input logic [  3:0] s_mac_rx_tready,
    input logic [255:0] s_mac_rx_tdata,
    input logic [ 31:0] s_mac_rx_tkeep,
    input logic [  3:0] s_mac_rx_tlast,
    input logic [  3:0] s_mac_rx_tuser,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [ 15:0] s_axil_awaddr,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [ 15:0] s_axil_araddr,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic         irq
);
  import bru_chk_pkg::fail;

  localparam int LITE_RESPONSE_CYCLES = 16;
  localparam int READ_IDS = 16;

  // The first edge of the simulation has no defined past
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // RESET
  // Taken literally from the reset rules: in every cycle with rst high the
  // readies and valids are low, XOFF is all ones and irq is low.
  assert property (@(posedge clk) started && rst |->
      s_link_tready == '0 && s_mac_rx_tready == '0 && !m_axi_bready && !m_axi_rready &&
      !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else fail("a ready output is high while rst is high");

  assert property (@(posedge clk) started && rst |->
      m_mac_tx_tvalid == '0 && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
      !s_axil_bvalid && !s_axil_rvalid)
  else fail("a valid output is high while rst is high");

  assert property (@(posedge clk) started && rst |-> m_xoff == '1 && !irq)
  else fail("XOFF not all ones or irq high while rst is high");

  // Readies that never hold off outside reset
  assert property (@(posedge clk) started && !rst |-> s_link_tready == '1)
  else fail("s_link_tready low outside reset");

  assert property (@(posedge clk) started && !rst |-> s_mac_rx_tready == '1)
  else fail("s_mac_rx_tready low outside reset");

  assert property (@(posedge clk) started && !rst |-> m_axi_rready)
  else fail("m_axi_rready low outside reset");

  assert property (@(posedge clk) started && $fell(rst) |-> m_axi_bready)
  else fail("m_axi_bready low in the first cycle after reset");

  // AXI4-STREAM
  for (genvar i = 0; i < 4; i++) begin : g_stream
    // link, driven by the front end
    assert property (@(posedge clk) disable iff (rst)
        s_link_tvalid[i] && !s_link_tready[i] |=> s_link_tvalid[i] &&
        $stable(
        {s_link_tdata[i*64+:64], s_link_tkeep[i*8+:8], s_link_tlast[i],
                 s_link_tdest[i*4+:4], s_link_tuser[i]}
    ))
    else fail($sformatf("link %0d payload changed before tready", i));

    // MAC transmit, driven by the block
    assert property (@(posedge clk) disable iff (rst)
        m_mac_tx_tvalid[i] && !m_mac_tx_tready[i] |=> m_mac_tx_tvalid[i] &&
        $stable(
        {m_mac_tx_tdata[i*64+:64], m_mac_tx_tkeep[i*8+:8], m_mac_tx_tlast[i]}
    ))
    else fail($sformatf("MAC %0d TX valid dropped or payload changed before tready", i));

    assert property (@(posedge clk) disable iff (rst)
        m_mac_tx_tvalid[i] && m_mac_tx_tready[i] && !m_mac_tx_tlast[i] |=> m_mac_tx_tvalid[i])
    else fail($sformatf("MAC %0d TX idle cycle inside a frame", i));

    assert property (@(posedge clk) disable iff (rst)
        m_mac_tx_tvalid[i] && !m_mac_tx_tlast[i] |-> m_mac_tx_tkeep[i*8+:8] == 8'hff)
    else fail($sformatf("MAC %0d TX partial TKEEP before the last beat", i));

    assert property (@(posedge clk) disable iff (rst)
        m_mac_tx_tvalid[i] |-> m_mac_tx_tkeep[i*8+:8] != 8'h00 &&
        ((m_mac_tx_tkeep[i*8+:8] + 8'h01) & m_mac_tx_tkeep[i*8+:8]) == 8'h00)
    else fail($sformatf("MAC %0d TX TKEEP not packed from lane 0", i));

    // MAC receive, driven by the MAC
    assert property (@(posedge clk) disable iff (rst)
        s_mac_rx_tvalid[i] && !s_mac_rx_tready[i] |=> s_mac_rx_tvalid[i] &&
        $stable(
        {s_mac_rx_tdata[i*64+:64], s_mac_rx_tkeep[i*8+:8], s_mac_rx_tlast[i], s_mac_rx_tuser[i]}
    ))
    else fail($sformatf("MAC %0d RX payload changed before tready", i));
  end

  // AXI4 MANAGER
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else fail("AXI AW valid dropped or payload changed before awready");

  assert property (@(posedge clk) disable iff (rst)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else fail("AXI W valid dropped or payload changed before wready");

  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else fail("AXI AR valid dropped or payload changed before arready");

  assert property (@(posedge clk) disable iff (rst)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ))
  else fail("AXI B valid dropped or payload changed before bready");

  assert property (@(posedge clk) disable iff (rst)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ))
  else fail("AXI R valid dropped or payload changed before rready");

  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awid == 4'd0)
  else fail("AXI AW size, burst type or ID not 5, INCR and 0");

  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01)
  else fail("AXI AR size or burst type not 5 and INCR");

  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd32 <= 13'd4096)
  else fail("AXI write burst crosses 4 KB");

  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} + ({5'd0, m_axi_arlen} + 13'd1) * 13'd32 <= 13'd4096)
  else fail("AXI read burst crosses 4 KB");

  assert property (@(posedge clk) disable iff (rst) m_axi_wvalid |-> m_axi_wstrb == '1)
  else fail("AXI W strobes not all set");

  // Write bursts against their addresses, in either order, and read IDs
  // against outstanding bursts
  int          aw_len_q       [$];
  int          w_len_q        [$];
  int          w_beat = 0;
  logic [15:0] read_busy = '0;
  always @(posedge clk) begin
    if (rst) begin
      aw_len_q.delete();
      w_len_q.delete();
      w_beat = 0;
      read_busy = '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_len_q.push_back(int'(m_axi_awlen) + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat++;
        if (m_axi_wlast) begin
          w_len_q.push_back(w_beat);
          w_beat = 0;
        end else if (w_beat > 256) begin
          fail("AXI write burst longer than 256 beats");
          w_beat = 0;
        end
      end
      while (aw_len_q.size() != 0 && w_len_q.size() != 0) begin
        if (aw_len_q[0] != w_len_q[0])
          fail($sformatf("AXI WLAST after %0d beats of a %0d-beat burst", w_len_q[0], aw_len_q[0]));
        void'(aw_len_q.pop_front());
        void'(w_len_q.pop_front());
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) read_busy[m_axi_rid] = 1'b0;
      if (m_axi_arvalid && m_axi_arready) begin
        if (read_busy[m_axi_arid])
          fail($sformatf("AXI ARID %0d reused before its RLAST", m_axi_arid));
        read_busy[m_axi_arid] = 1'b1;
      end
    end
  end

  // AXI4-LITE
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else fail("AXI4-Lite B valid dropped or payload changed before bready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail("AXI4-Lite R valid dropped or payload changed before rready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else fail("AXI4-Lite AW valid dropped or address changed before awready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else fail("AXI4-Lite W valid dropped or data changed before wready");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else fail("AXI4-Lite AR valid dropped or address changed before arready");

  assert property (@(posedge clk) disable iff (rst) s_axil_awready == s_axil_wready)
  else fail("AXI4-Lite awready and wready not raised together");

  assert property (@(posedge clk) disable iff (rst)
      s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else fail("AXI4-Lite awready without both valids");

  assert property (@(posedge clk) disable iff (rst) s_axil_arready |-> s_axil_arvalid)
  else fail("AXI4-Lite arready without arvalid");

  // Responses within 16 cycles, at most one of each kind in progress
  int lite_write_wait = -1;
  int lite_read_wait = -1;
  always @(posedge clk) begin
    if (rst) begin
      lite_write_wait = -1;
      lite_read_wait  = -1;
    end else begin
      if (s_axil_bvalid && lite_write_wait == -1)
        fail("AXI4-Lite write response without a request");
      if (s_axil_rvalid && lite_read_wait == -1) fail("AXI4-Lite read response without a request");
      if (s_axil_bvalid) lite_write_wait = -2;
      if (s_axil_rvalid) lite_read_wait = -2;
      if (s_axil_bvalid && s_axil_bready) lite_write_wait = -1;
      if (s_axil_rvalid && s_axil_rready) lite_read_wait = -1;
      if (lite_write_wait >= 0 && ++lite_write_wait > LITE_RESPONSE_CYCLES)
        fail("AXI4-Lite write response later than 16 cycles");
      if (lite_read_wait >= 0 && ++lite_read_wait > LITE_RESPONSE_CYCLES)
        fail("AXI4-Lite read response later than 16 cycles");
      if (s_axil_awvalid && s_axil_awready) lite_write_wait = 0;
      if (s_axil_arvalid && s_axil_arready) lite_read_wait = 0;
    end
  end
endmodule

// Session end checks across the allocator, the splicer, the window tracker and control.
module bru_top_drain_chk #(
    parameter int NUM_DESTS = 32
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   reserve_valid,
    input logic [            4:0] reserve_dest,
    input logic [  NUM_DESTS-1:0] dest_empty,
    input logic                   cfg_dest_we,
    input logic [            4:0] cfg_dest_index,
    input logic                   cfg_dest_enable,
    input logic [NUM_DESTS*3-1:0] dest_state
);
  import bru_chk_pkg::fail;

  localparam logic [2:0] DEST_DRAINING = 3'd5;

  // A frame asks for its sequence number only once its slot's charge is visible to the drain.
  assert property (@(posedge clk) disable iff (rst) reserve_valid |-> !dest_empty[reserve_dest])
  else fail($sformatf("reservation for destination %0d while it reads empty", reserve_dest));

  // No row write with ENABLE set reaches the units while the destination is DRAINING.
  assert property (@(posedge clk) disable iff (rst)
      cfg_dest_we && cfg_dest_enable |-> dest_state[cfg_dest_index*3+:3] != DEST_DRAINING)
  else fail($sformatf("enabling row write for DRAINING destination %0d", cfg_dest_index));
endmodule

// No-copy report and reference table checks across the memory interface, the window tracker and
// the allocator.
module bru_top_nocopy_chk #(
    parameter int WRITE_REFS = 64,
    parameter int READ_REFS  = 249,
    parameter int FIRST_REFS = 212
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             write_give_up,
    input logic [                     13:0] write_give_up_slot,
    input logic                             read_give_up,
    input logic [                     13:0] read_give_up_slot,
    input logic                             nocopy_take,
    input logic [                     13:0] nocopy_take_slot,
    input logic                             grant,
    input logic [                     13:0] grant_slot,
    input logic [                      5:0] free_valid,
    input logic [                   6*14-1:0] free_slot,
    input logic [WRITE_REFS+READ_REFS-1:0] entry_valid,
    input logic [WRITE_REFS+READ_REFS-1:0] entry_pending
);
  import bru_chk_pkg::fail;

  localparam int POP_REFS = READ_REFS - FIRST_REFS;
  // references each read part holds at most, from the allocator's sizing
  localparam int FIRST_HELD_MAX = FIRST_REFS - 8;
  localparam int POP_HELD_MAX = POP_REFS - 8;

  // REPORTS HOLD THEIR SLOT
  // A no-copy report is made while its write or read holds the slot. No report may still wait
  // in the memory interface or the tracker's intake when its slot is freed or handed out
  // again, so a report never meets a later frame of its slot.
  int waiting[int];

  always @(posedge clk) begin
    if (rst) begin
      waiting.delete();
    end else begin
      if (nocopy_take) begin
        if (!waiting.exists(int'(nocopy_take_slot)))
          fail($sformatf("no-copy report of slot %0d taken but never made", nocopy_take_slot));
        else if (--waiting[int'(nocopy_take_slot)] == 0) waiting.delete(int'(nocopy_take_slot));
      end
      for (int lane = 0; lane < 6; lane++) begin
        if (free_valid[lane] && waiting.exists(int'(free_slot[lane*14+:14])))
          fail($sformatf("slot %0d freed while its no-copy report waits", free_slot[lane*14+:14]));
      end
      if (grant && waiting.exists(int'(grant_slot)))
        fail($sformatf("slot %0d handed out while its no-copy report waits", grant_slot));
      if (write_give_up) waiting[int'(write_give_up_slot)]++;
      if (read_give_up) waiting[int'(read_give_up_slot)]++;
    end
  end

  // READ PART BOUNDS
  // Entries with a reference left, pending entries aside, stay within the bound that sizes
  // each read part of the reference table.
  int first_held;
  int pop_held;

  always_comb begin
    first_held = 0;
    pop_held   = 0;
    for (int entry = WRITE_REFS; entry < WRITE_REFS + POP_REFS; entry++)
      pop_held += int'(entry_valid[entry] && !entry_pending[entry]);
    for (int entry = WRITE_REFS + POP_REFS; entry < WRITE_REFS + READ_REFS; entry++)
      first_held += int'(entry_valid[entry] && !entry_pending[entry]);
  end

  assert property (@(posedge clk) disable iff (rst) first_held <= FIRST_HELD_MAX)
  else fail($sformatf("%0d first-copy entries hold references, bound %0d", first_held,
                      FIRST_HELD_MAX));

  assert property (@(posedge clk) disable iff (rst) pop_held <= POP_HELD_MAX)
  else fail($sformatf("%0d pop entries hold references, bound %0d", pop_held, POP_HELD_MAX));
endmodule
