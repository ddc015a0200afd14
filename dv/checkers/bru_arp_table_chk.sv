// RAM read-modify-write rules of the ARP table walk and its reply slots.
module bru_arp_table_chk #(
    parameter int NUM_DESTS = 32
) (
    input logic clk,
    input logic rst,
    input logic [$clog2(2*NUM_DESTS)-1:0] walk_pointer,
    input logic walk1_valid,
    input logic [$clog2(2*NUM_DESTS)-1:0] walk1_entry,
    input logic walk2_valid,
    input logic [$clog2(2*NUM_DESTS)-1:0] walk2_entry,
    input logic timer_write,
    input logic [1:0] row_mac_write,
    input logic [$clog2(NUM_DESTS)-1:0] row_dest,
    input logic [1:0] mac_write,
    input logic walk_mac_write,
    input logic walk_apply,
    input logic walk_learn,
    input logic walk_update,
    input logic reply_learn,
    input logic [5:0] reply_slot,
    input logic [2*NUM_DESTS-1:0] reply_hit,
    input logic [2*NUM_DESTS-1:0] learn,
    input logic [5:0] learn_slot[2*NUM_DESTS],
    input logic row_valid,
    input logic [63:0] row_old_ip,
    input logic [31:0] ip[2*NUM_DESTS],
    input logic [3:0] request_valid,
    input logic [31:0] request_ip,
    input logic [2*NUM_DESTS-1:0] known,
    input logic [NUM_DESTS-1:0] flip,
    input logic [NUM_DESTS-1:0] resolved
);

  localparam int ENTRIES = 2 * NUM_DESTS;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int DEST_W = $clog2(NUM_DESTS);

  logic walk_side;
  logic [DEST_W-1:0] walk_dest;
  logic [DEST_W-1:0] mac_write_address[2];
  logic [DEST_W-1:0] mac_write_address_past[2];
  logic [1:0] mac_write_past;
  logic [5:0] slot_read_past;

  assign walk_side = walk2_entry[0];
  assign walk_dest = walk2_entry[ENTRY_W-1:1];

  always_comb begin
    for (int side = 0; side < 2; side++)
    mac_write_address[side] = row_mac_write[side] ? row_dest : walk_dest;
  end

  always_ff @(posedge clk) begin
    mac_write_past <= rst ? 2'b00 : mac_write;
    mac_write_address_past <= mac_write_address;
    slot_read_past <= learn_slot[walk1_entry];
  end

  // IP RAMS
  // Both RAM copies agree with the addresses in flops once a row has been written.
  logic [NUM_DESTS-1:0] written;

  always_ff @(posedge clk) begin
    if (rst) written <= '0;
    else if (row_valid) written[row_dest] <= 1'b1;
  end

  a_row_ip_current :
  assert property (@(posedge clk) disable iff (rst)
    row_valid && written[row_dest] |->
      row_old_ip == {ip[2*row_dest+1], ip[2*row_dest]});

  a_request_ip :
  assert property (@(posedge clk) disable iff (rst)
    request_valid != 4'd0 |-> request_ip == ip[walk2_entry]);

  // TIMER RAM
  // The walk alone writes timers, to the entry it read two cycles before, and never reads an
  // entry whose write is still on its way.
  a_timer_write_entry :
  assert property (@(posedge clk) disable iff (rst) timer_write |-> walk2_entry == $past(
      walk_pointer, 2
  ));

  a_timer_no_overlap :
  assert property (@(posedge clk) disable iff (rst)
    (!walk1_valid || walk_pointer != walk1_entry) && (!walk2_valid || walk_pointer != walk2_entry));

  // MAC RAMS
  a_mac_one_writer :
  assert property (@(posedge clk) disable iff (rst) !(walk_mac_write && row_mac_write[walk_side]));

  // an update taken from a MAC RAM read a word that was not being written
  a_mac_read_settled :
  assert property (@(posedge clk) disable iff (rst)
    walk_update && !walk_learn |->
      !(mac_write_past[walk_side] && mac_write_address_past[walk_side] == walk_dest));

  // UPDATES
  // An update goes out only for a known entry, server or standby, with that entry's address.
  a_update_known :
  assert property (@(posedge clk) disable iff (rst) walk_update |-> known[walk2_entry]);

  a_update_ip :
  assert property (@(posedge clk) disable iff (rst) walk_update |-> request_ip == ip[walk2_entry]);

  // resolved follows the server entry alone
  for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : resolved_checks
    a_resolved_server :
    assert property (@(posedge clk) disable iff (rst)
      resolved[dest] && !$past(rst) |-> $past(flip[dest] ? known[2*dest+1] : known[2*dest]));
  end

  // REPLY SLOTS
  // the slot read for an applied reply is still the entry's slot
  a_slot_read_current :
  assert property (@(posedge clk) disable iff (rst)
    walk_apply && walk_learn |-> slot_read_past == learn_slot[walk2_entry]);

  // a slot is reused only after every entry that points to it has taken its MAC
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : slot_checks
    a_slot_free :
    assert property (@(posedge clk) disable iff (rst)
      reply_learn && learn[entry] && !reply_hit[entry] &&
        !(walk_apply && walk2_entry == ENTRY_W'(entry)) |->
        learn_slot[entry] != reply_slot);
  end

endmodule
