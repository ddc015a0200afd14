// Random and directed test of bru_slot_alloc against a slot ownership and reference model.
`include "slot_set.svh"

module tb_slot_alloc;

  localparam int NUM_SLOTS = 16384;
  localparam int NUM_DESTS = 32;
  localparam int WRITE_REFS = 64;
  localparam int READ_REFS = 249;
  localparam int FIRST_REFS = 212;
  localparam int POP_REFS = READ_REFS - FIRST_REFS;
  localparam int LANES = 4;
  localparam int TAKE_LANES = 2;
  localparam int DROP_LANES = 5;
  localparam int FILL_CYCLES = NUM_SLOTS / 8;
  localparam int QUOTA_MAX = 32767;
  localparam int READS_MAX = 2;
  localparam int ENTRY_GRACE = 8;  // cycles a pending table entry may wait for its drain
  localparam int QUIET_CYCLES = 80;
  localparam int WATCHDOG_CYCLES = 3_000_000;

  // slot states of the model
  localparam int FREE = 0;  // in the pool, timer cancel seen
  localparam int HELD = 1;  // allocated
  localparam int WAIT = 2;  // freed by the references, timer cancel not seen yet

  // table entry kinds; a read stripe is numbered by its take lane plus one
  localparam int NONE = -1;
  localparam int WRITE_ENTRY = 0;
  localparam int POP_ENTRY = 1;
  localparam int FIRST_ENTRY = 2;
  localparam int PART_SIZE[3] = '{WRITE_REFS, POP_REFS, FIRST_REFS};

  logic                     clk = 1'b0;
  logic                     rst = 1'b1;

  logic                     cfg_dest_we;
  logic [              4:0] cfg_dest_index;
  logic [             14:0] cfg_dest_quota;
  logic                     s_alloc_valid;
  logic                     s_alloc_ready;
  logic [              4:0] s_alloc_dest;
  logic                     m_alloc_rsp_valid;
  logic                     m_alloc_rsp_ok;
  logic [             13:0] m_alloc_rsp_slot;
  logic                     s_cancel_valid;
  logic [             13:0] s_cancel_slot;
  logic                     s_write_done_valid;
  logic [             13:0] s_write_done_slot;
  logic [        LANES-1:0] s_release_valid;
  logic [     LANES*14-1:0] s_release_slot;
  logic [      LANES*5-1:0] s_release_dest;
  logic [   TAKE_LANES-1:0] s_read_ref_valid;
  logic [TAKE_LANES*14-1:0] s_read_ref_slot;
  logic [   DROP_LANES-1:0] s_read_drop_valid;
  logic [DROP_LANES*14-1:0] s_read_drop_slot;
  logic                     m_cancel_valid;
  logic                     m_cancel_ready;
  logic [             13:0] m_cancel_slot;
  logic [    NUM_DESTS-1:0] m_dest_room;
  logic [ NUM_DESTS*15-1:0] m_dest_occupancy;
  logic [    NUM_DESTS-1:0] m_dest_empty;
  logic                     m_fill_done;

  bru_slot_alloc #(
      .NUM_SLOTS (NUM_SLOTS),
      .NUM_DESTS (NUM_DESTS),
      .WRITE_REFS(WRITE_REFS),
      .READ_REFS (READ_REFS),
      .FIRST_REFS(FIRST_REFS)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .cfg_dest_we       (cfg_dest_we),
      .cfg_dest_index    (cfg_dest_index),
      .cfg_dest_quota    (cfg_dest_quota),
      .s_alloc_valid     (s_alloc_valid),
      .s_alloc_ready     (s_alloc_ready),
      .s_alloc_dest      (s_alloc_dest),
      .m_alloc_rsp_valid (m_alloc_rsp_valid),
      .m_alloc_rsp_ok    (m_alloc_rsp_ok),
      .m_alloc_rsp_slot  (m_alloc_rsp_slot),
      .s_cancel_valid    (s_cancel_valid),
      .s_cancel_slot     (s_cancel_slot),
      .s_write_done_valid(s_write_done_valid),
      .s_write_done_slot (s_write_done_slot),
      .s_release_valid   (s_release_valid),
      .s_release_slot    (s_release_slot),
      .s_release_dest    (s_release_dest),
      .s_read_ref_valid  (s_read_ref_valid),
      .s_read_ref_slot   (s_read_ref_slot),
      .s_read_drop_valid (s_read_drop_valid),
      .s_read_drop_slot  (s_read_drop_slot),
      .m_cancel_valid    (m_cancel_valid),
      .m_cancel_ready    (m_cancel_ready),
      .m_cancel_slot     (m_cancel_slot),
      .m_dest_room       (m_dest_room),
      .m_dest_occupancy  (m_dest_occupancy),
      .m_dest_empty      (m_dest_empty),
      .m_fill_done       (m_fill_done)
  );

  always #5 clk = !clk;

  // MODEL
  int state[NUM_SLOTS];
  int slot_dest[NUM_SLOTS];
  bit write_ref[NUM_SLOTS];
  int reads[NUM_SLOTS];
  bit released[NUM_SLOTS];
  int entry_kind[NUM_SLOTS];  // table entry of the slot: NONE, WRITE_ENTRY, POP_ENTRY, FIRST_ENTRY
  int held_count[NUM_DESTS];
  int waiting_count[NUM_DESTS];
  int quota[NUM_DESTS];
  int quota_written[NUM_DESTS];  // cycle of the last quota write
  int free_slots;
  int entries[3];  // live entries of the write half and of the two read stripes
  int grace[3][$];  // cycles at which freed entries' grace ends, per part of the table
  slot_set write_pending = new();
  slot_set cancel_pending = new();
  slot_set unreleased = new();
  slot_set reading = new();

  typedef struct {
    int dest;
    int accept_cycle;
    int quota;
    int held;
    int waiting;
    int free_slots;
    int write_entries;
    bit quiet_grants;
    bit quota_stable;
    bit exact;
  } request_t;
  request_t requests[$];

  typedef struct {
    int dest;
    int value;
  } quota_write_t;
  quota_write_t quota_queue                                                   [$];

  // KNOBS (percent per cycle)
  int unsigned  p_alloc = 0;
  int unsigned  p_write_done = 0;
  int unsigned  p_cancel = 0;
  int unsigned  p_cancel_mark = 0;
  int unsigned  p_read_ref = 0;
  int unsigned  p_drop = 0;
  int unsigned  p_release = 0;
  int unsigned  p_combo = 0;
  int unsigned  p_cancel_ready = 100;
  int unsigned  p_quota_write = 0;  // per mille
  int unsigned  dest_span = 4;
  int unsigned  quota_low = 1;
  int unsigned  quota_high = 64;
  int unsigned  reset_request = 0;
  int           probe_dest = -1;  // one request with an exact expected answer

  // STATISTICS
  int unsigned  cycle = 0;
  int unsigned  since_reset = 0;
  int unsigned  last_grant_cycle = 0;
  int unsigned  grants = 0;
  int unsigned  refusals = 0;
  int unsigned  fill_refusals = 0;
  int unsigned  frees = 0;
  int unsigned  cancels = 0;
  int unsigned  resets = 0;
  int unsigned  first_cycle_requests = 0;
  int unsigned  probes = 0;
  int unsigned  combo_release_drop = 0;
  int unsigned  combo_release_last_drop = 0;
  int unsigned  combo_release_write_done = 0;
  int unsigned  combo_release_take = 0;
  int unsigned  combo_take_drop = 0;
  int unsigned  combo_double_drop = 0;
  int unsigned  combo_write_done_take = 0;
  int unsigned  combo_move = 0;
  int unsigned  combo_two_takes = 0;
  int unsigned  combo_same_take = 0;
  int unsigned  p_same_take = 5;
  int           granted_slots                                                 [$];
  string        failure = "";

  function automatic void fail(string message);
    if (failure == "") begin
      failure = message;
      $display("%0t cycle %0d: %s", $time, cycle, message);
    end
  endfunction

  function automatic int occupancy_of(int dest);
    return int'(m_dest_occupancy[dest*15+:15]);
  endfunction

  function automatic void model_reset();
    // frees still waiting for their cancel are cut off by the reset
    foreach (waiting_count[dest]) frees -= waiting_count[dest];
    foreach (state[slot]) begin
      state[slot] = FREE;
      write_ref[slot] = 1'b0;
      reads[slot] = 0;
      released[slot] = 1'b0;
      entry_kind[slot] = NONE;
    end
    foreach (held_count[dest]) begin
      held_count[dest] = 0;
      waiting_count[dest] = 0;
      quota[dest] = 0;
      quota_written[dest] = 0;
    end
    free_slots = NUM_SLOTS;
    foreach (entries[part]) begin
      entries[part] = 0;
      grace[part].delete();
    end
    write_pending.clear();
    cancel_pending.clear();
    unreleased.clear();
    reading.clear();
    requests.delete();
    quota_queue.delete();
  endfunction

  function automatic int entries_in_use(int part);
    int waiting = 0;
    foreach (grace[part][index]) if (grace[part][index] > cycle) waiting++;
    return entries[part] + waiting;
  endfunction

  function automatic void prune_grace();
    foreach (grace[part]) begin
      while (grace[part].size() > 0 && grace[part][0] <= cycle) void'(grace[part].pop_front());
    end
  endfunction

  function automatic void drop_entry(int slot);
    entries[entry_kind[slot]]--;
    grace[entry_kind[slot]].push_back(cycle + ENTRY_GRACE);
    entry_kind[slot] = NONE;
  endfunction

  // A take counts on a read entry of the slot. Otherwise it puts the slot in its lane's stripe,
  // moving a write entry there.
  function automatic void model_take(int lane, int slot);
    if (entry_kind[slot] == WRITE_ENTRY) begin
      drop_entry(slot);
      combo_move++;
    end
    if (entry_kind[slot] == NONE) begin
      entry_kind[slot] = lane + 1;
      entries[lane+1]++;
    end
    reads[slot]++;
    reading.add(slot);
  endfunction

  // a slot's references after all events of a cycle
  function automatic void settle(int slot);
    if (state[slot] != HELD) return;
    if (entry_kind[slot] != NONE && !write_ref[slot] && reads[slot] == 0) drop_entry(slot);
    if (released[slot] && !write_ref[slot] && reads[slot] == 0) begin
      state[slot] = WAIT;
      held_count[slot_dest[slot]]--;
      waiting_count[slot_dest[slot]]++;
      frees++;
      unreleased.remove(slot);
      reading.remove(slot);
      write_pending.remove(slot);
      cancel_pending.remove(slot);
    end
  endfunction

  // RESPONSES AND CANCELS
  task automatic take_response();
    request_t request;
    int slot;
    if (requests.size() == 0) begin
      fail("slot response without a request");
      return;
    end
    request = requests.pop_front();
    slot = int'(m_alloc_rsp_slot);
    // With one write entry left the allocator offers it every other cycle, so that case may
    // go either way.
    if (request.exact && request.write_entries != WRITE_REFS - 1) begin
      probes++;
      if (m_alloc_rsp_ok != (request.held < request.quota && request.free_slots > 0 &&
                             request.write_entries < WRITE_REFS)) begin
        fail($sformatf(
             "quiet request for destination %0d answered %0b with %0d held, quota %0d",
             request.dest,
             m_alloc_rsp_ok,
             request.held,
             request.quota
             ));
      end
    end
    // the charge of a grant is visible in the flag when the response comes out
    if (m_alloc_rsp_ok && m_dest_empty[request.dest])
      fail($sformatf("destination %0d reads empty in the cycle of its grant", request.dest));
    if (m_alloc_rsp_ok) begin
      if (request.accept_cycle + 1 < FILL_CYCLES) begin
        fail($sformatf(
             "slot %0d granted %0d cycles after reset, during the fill", slot, request.accept_cycle
             ));
      end
      if (state[slot] != FREE) begin
        fail($sformatf(
             "slot %0d handed out while %s",
             slot,
             (state[slot] == HELD) ? "held" : "awaiting its timer cancel"
             ));
        return;
      end
      if (held_count[request.dest] >= request.quota) begin
        fail($sformatf(
             "destination %0d granted with %0d held against quota %0d",
             request.dest,
             held_count[request.dest],
             request.quota
             ));
      end
      if (entries[WRITE_ENTRY] >= WRITE_REFS) begin
        fail("grant with every write reference entry in use");
      end
      grants++;
      last_grant_cycle = cycle;
      state[slot] = HELD;
      slot_dest[slot] = request.dest;
      write_ref[slot] = 1'b1;
      reads[slot] = 0;
      released[slot] = 1'b0;
      entry_kind[slot] = WRITE_ENTRY;
      entries[WRITE_ENTRY]++;
      granted_slots.push_back(slot);
      held_count[request.dest]++;
      free_slots--;
      if ($urandom_range(99) < p_cancel_mark) begin
        cancel_pending.add(slot);
      end else begin
        write_pending.add(slot);
        unreleased.add(slot);
      end
    end else begin
      refusals++;
      if (request.accept_cycle + 1 < FILL_CYCLES) begin
        fill_refusals++;
      end else if (request.accept_cycle > FILL_CYCLES + 16 && request.quiet_grants &&
                   request.quota_stable &&
                   request.held + request.waiting + 2 < request.quota &&
                   request.free_slots >= 16 && request.write_entries + 4 < WRITE_REFS) begin
        fail($sformatf(
             "destination %0d refused with %0d held, %0d awaiting cancel, quota %0d, %0d free",
             request.dest,
             request.held,
             request.waiting,
             request.quota,
             request.free_slots
             ));
      end
    end
  endtask

  task automatic take_cancel();
    int slot = int'(m_cancel_slot);
    if (state[slot] != WAIT) begin
      fail($sformatf(
           "timer cancel for slot %0d, which is %s",
           slot,
           (state[slot] == HELD) ? "still referenced or unreleased" : "already free"
           ));
      return;
    end
    state[slot] = FREE;
    waiting_count[slot_dest[slot]]--;
    free_slots++;
    cancels++;
  endtask

  // STIMULUS
  logic [LANES-1:0] release_valid_next;
  logic [LANES*14-1:0] release_slot_next;
  logic [LANES*5-1:0] release_dest_next;
  logic [DROP_LANES-1:0] drop_valid_next;
  logic [DROP_LANES*14-1:0] drop_slot_next;
  logic [TAKE_LANES-1:0] take_valid_next;
  logic [TAKE_LANES*14-1:0] take_slot_next;

  task automatic drive_events();
    int touched[$];
    int taken_now[int];
    int dropped_now[int];
    bit released_now[int];
    bit write_done_now[int];
    int slot;
    int dest;

    release_valid_next = '0;
    release_slot_next  = '0;
    release_dest_next  = '0;
    drop_valid_next    = '0;
    drop_slot_next     = '0;
    take_valid_next    = '0;
    take_slot_next     = '0;
    s_write_done_valid <= 1'b0;
    s_cancel_valid     <= 1'b0;

    // read takes first, so they see the state before the cycle: lane 0 pops any unreleased
    // slot, lane 1 mostly takes the first copy of a slot whose write is still open
    for (int lane = 0; lane < TAKE_LANES; lane++) begin
      if (unreleased.size() > 0 && $urandom_range(99) < p_read_ref) begin
        slot = unreleased.pick();
        if (lane == 1 && write_pending.size() > 0 && $urandom_range(99) < 70) begin
          slot = write_pending.pick();
        end
        if (lane == 1 && take_valid_next[0] && $urandom_range(99) < p_same_take) begin
          slot = int'(take_slot_next[0+:14]);
        end
        if (unreleased.has(
                slot
            ) && reads[slot] < READS_MAX && (entry_kind[slot] == POP_ENTRY || entry_kind[slot] ==
                                             FIRST_ENTRY || (lane == 1 && taken_now.exists(
                slot
            )) || entries_in_use(
                lane + 1
            ) + 2 < PART_SIZE[lane+1])) begin
          if (taken_now.exists(slot)) combo_same_take++;
          if (lane == 1 && take_valid_next[0]) combo_two_takes++;
          model_take(lane, slot);
          taken_now[slot] = taken_now.exists(slot) ? taken_now[slot] + 1 : 1;
          touched.push_back(slot);
          take_valid_next[lane] = 1'b1;
          take_slot_next[lane*14+:14] = 14'(slot);
        end
      end
    end

    // write done
    if (write_pending.size() > 0 && $urandom_range(99) < p_write_done) begin
      slot = write_pending.pick();
      if (taken_now.exists(slot)) combo_write_done_take++;
      write_ref[slot] = 1'b0;
      write_pending.remove(slot);
      write_done_now[slot] = 1'b1;
      touched.push_back(slot);
      s_write_done_valid <= 1'b1;
      s_write_done_slot  <= 14'(slot);
    end

    // cancel of an unused allocation
    if (cancel_pending.size() > 0 && $urandom_range(99) < p_cancel) begin
      slot = cancel_pending.pick();
      write_ref[slot] = 1'b0;
      released[slot] = 1'b1;
      cancel_pending.remove(slot);
      touched.push_back(slot);
      s_cancel_valid <= 1'b1;
      s_cancel_slot  <= 14'(slot);
    end

    // read drops, at most the reads held before this cycle
    for (int lane = 0; lane < DROP_LANES; lane++) begin
      if (reading.size() > 0 && $urandom_range(99) < p_drop) begin
        slot = reading.pick();
        if (reads[slot] - (taken_now.exists(slot) ? taken_now[slot] : 0) > 0) begin
          if (taken_now.exists(slot)) combo_take_drop++;
          if (dropped_now.exists(slot)) begin
            combo_double_drop++;
            dropped_now[slot]++;
          end else begin
            dropped_now[slot] = 1;
          end
          reads[slot]--;
          if (reads[slot] == 0) reading.remove(slot);
          touched.push_back(slot);
          drop_valid_next[lane] = 1'b1;
          drop_slot_next[lane*14+:14] = 14'(slot);
        end
      end
    end

    // releases, biased towards slots touched in this cycle
    for (int lane = 0; lane < LANES; lane++) begin
      if (unreleased.size() > 0 && $urandom_range(99) < p_release) begin
        slot = unreleased.pick();
        if (touched.size() > 0 && $urandom_range(99) < p_combo) begin
          slot = touched[$urandom_range(touched.size()-1)];
        end
        if (unreleased.has(slot) && !released_now.exists(slot)) begin
          if (dropped_now.exists(slot)) begin
            combo_release_drop++;
            if (reads[slot] == 0 && !write_ref[slot]) combo_release_last_drop++;
          end
          if (write_done_now.exists(slot)) combo_release_write_done++;
          if (taken_now.exists(slot)) combo_release_take++;
          released[slot] = 1'b1;
          released_now[slot] = 1'b1;
          unreleased.remove(slot);
          write_pending.remove(slot);
          touched.push_back(slot);
          // a release with the write still pending keeps the write reference
          if (write_ref[slot]) write_pending.add(slot);
          release_valid_next[lane] = 1'b1;
          release_slot_next[lane*14+:14] = 14'(slot);
          release_dest_next[lane*5+:5] = 5'(slot_dest[slot]);
        end
      end
    end

    foreach (touched[index]) settle(touched[index]);

    s_release_valid   <= release_valid_next;
    s_release_slot    <= release_slot_next;
    s_release_dest    <= release_dest_next;
    s_read_drop_valid <= drop_valid_next;
    s_read_drop_slot  <= drop_slot_next;
    s_read_ref_valid  <= take_valid_next;
    s_read_ref_slot   <= take_slot_next;
  endtask

  // DIRECTED EVENTS
  // Directed cases queue events in groups; each cycle applies one group to the model and the
  // inputs, the same way as the random events.
  localparam int OP_ALLOC = 0;
  localparam int OP_WRITE_DONE = 1;
  localparam int OP_TAKE = 2;
  localparam int OP_DROP = 3;
  localparam int OP_RELEASE = 4;
  typedef struct {
    int group;
    int kind;
    int lane;
    int slot;
  } op_t;
  op_t directed_ops[$];
  bit directed = 1'b0;
  int op_group = 0;

  task automatic drive_directed();
    int touched[$];
    int group;
    release_valid_next = '0;
    drop_valid_next = '0;
    take_valid_next = '0;
    s_alloc_valid <= 1'b0;
    s_write_done_valid <= 1'b0;
    s_cancel_valid <= 1'b0;
    cfg_dest_we <= 1'b0;
    if (directed_ops.size() > 0) group = directed_ops[0].group;
    while (directed_ops.size() > 0 && directed_ops[0].group == group) begin
      op_t op = directed_ops.pop_front();
      case (op.kind)
        OP_ALLOC: begin
          request_t request;
          request.dest = op.slot;
          request.accept_cycle = since_reset + 1;
          request.quota = quota[op.slot];
          request.held = held_count[op.slot];
          request.waiting = waiting_count[op.slot];
          request.free_slots = free_slots;
          request.write_entries = entries_in_use(WRITE_ENTRY);
          request.quiet_grants = 1'b0;
          request.quota_stable = 1'b0;
          request.exact = 1'b0;
          requests.push_back(request);
          s_alloc_valid <= 1'b1;
          s_alloc_dest  <= 5'(op.slot);
        end
        OP_WRITE_DONE: begin
          write_ref[op.slot] = 1'b0;
          write_pending.remove(op.slot);
          s_write_done_valid <= 1'b1;
          s_write_done_slot  <= 14'(op.slot);
        end
        OP_TAKE: begin
          model_take(op.lane, op.slot);
          take_valid_next[op.lane] = 1'b1;
          take_slot_next[op.lane*14+:14] = 14'(op.slot);
        end
        OP_DROP: begin
          reads[op.slot]--;
          if (reads[op.slot] == 0) reading.remove(op.slot);
          drop_valid_next[op.lane] = 1'b1;
          drop_slot_next[op.lane*14+:14] = 14'(op.slot);
        end
        default: begin
          released[op.slot] = 1'b1;
          unreleased.remove(op.slot);
          write_pending.remove(op.slot);
          if (write_ref[op.slot]) write_pending.add(op.slot);
          release_valid_next[op.lane] = 1'b1;
          release_slot_next[op.lane*14+:14] = 14'(op.slot);
          release_dest_next[op.lane*5+:5] = 5'(slot_dest[op.slot]);
        end
      endcase
      if (op.kind != OP_ALLOC) touched.push_back(op.slot);
    end
    foreach (touched[index]) settle(touched[index]);
    s_release_valid   <= release_valid_next;
    s_release_slot    <= release_slot_next;
    s_release_dest    <= release_dest_next;
    s_read_drop_valid <= drop_valid_next;
    s_read_drop_slot  <= drop_slot_next;
    s_read_ref_valid  <= take_valid_next;
    s_read_ref_slot   <= take_slot_next;
  endtask

  task automatic task_op(int kind, int lane, int slot, bit same_cycle = 1'b0);
    if (!same_cycle) op_group++;
    directed_ops.push_back('{group: op_group, kind: kind, lane: lane, slot: slot});
  endtask

  task automatic run_ops(int settle_cycles = 6);
    while (directed_ops.size() > 0) @(posedge clk);
    repeat (settle_cycles) @(posedge clk);
  endtask

  task automatic expect_state(string where, int slot, int expected);
    if (state[slot] != expected)
      fail($sformatf(
           "%s: slot %0d in model state %0d, expected %0d", where, slot, state[slot], expected));
  endtask

  // ACK OF A FRAME WHOSE READ IS IN FLIGHT
  // A slot is released by its ack while a read reference holds it. It is freed, and its timer
  // cancelled, only once that reference drops. Three variants: the ack after the pop with the
  // memory interface giving the read up, the ack in the cycle of the pop with a builder
  // dropping it, and the ack while the first copy still waits in a new-frame queue.
  task automatic case_ack_while_read_held();
    int slot;
    int granted_before;
    directed = 1'b1;
    for (int variant = 0; variant < 3; variant++) begin
      granted_before = granted_slots.size();
      task_op(OP_ALLOC, 0, 1);
      run_ops(6);
      if (granted_slots.size() != granted_before + 1) begin
        fail($sformatf("directed variant %0d: allocation refused", variant));
        break;
      end
      slot = granted_slots[$];
      // first copy recorded by the splicer while the write is open
      task_op(OP_TAKE, 1, slot);
      task_op(OP_WRITE_DONE, 0, slot);
      if (variant < 2) task_op(OP_DROP, variant + 1, slot);
      run_ops();
      if (variant == 0) begin
        task_op(OP_TAKE, 0, slot);
        task_op(OP_RELEASE, 2, slot);
        run_ops(20);
        expect_state("ack after the pop", slot, HELD);
        task_op(OP_DROP, 4, slot);
      end else if (variant == 1) begin
        task_op(OP_TAKE, 0, slot);
        task_op(OP_RELEASE, 0, slot, 1'b1);
        run_ops(20);
        expect_state("ack with the pop", slot, HELD);
        task_op(OP_DROP, 3, slot);
      end else begin
        task_op(OP_RELEASE, 3, slot);
        run_ops(20);
        expect_state("ack before the first copy is sent", slot, HELD);
        task_op(OP_DROP, 1, slot);
      end
      run_ops(1);
      if (state[slot] == HELD)
        fail($sformatf("directed variant %0d: slot %0d not freed after the last drop", variant, slot
             ));
      run_ops(20);
      expect_state($sformatf("directed variant %0d after the cancel", variant), slot, FREE);
    end
    directed = 1'b0;
    $display("directed ack while read held: 3 variants run");
  endtask

  // WRITE GIVEN UP AFTER ITS FIRST COPY LEFT
  // The record moves the slot's entry into the first-copy part with its write reference. The
  // first copy is sent, a pop takes a read, the frame is acknowledged and the read is given up
  // and returned first (lane 4). The write reference, held until its no-copy report is back,
  // keeps the slot; the returned write then frees it.
  task automatic case_write_returned_last();
    int slot;
    int granted_before;
    directed = 1'b1;
    granted_before = granted_slots.size();
    task_op(OP_ALLOC, 0, 1);
    run_ops(6);
    if (granted_slots.size() != granted_before + 1) begin
      fail("write returned last: allocation refused");
      directed = 1'b0;
      return;
    end
    slot = granted_slots[$];
    task_op(OP_TAKE, 1, slot);
    run_ops();
    task_op(OP_DROP, 1, slot);
    run_ops(20);
    if (entry_kind[slot] != FIRST_ENTRY)
      fail($sformatf("write returned last: slot %0d entry kind %0d", slot, entry_kind[slot]));
    task_op(OP_TAKE, 0, slot);
    task_op(OP_RELEASE, 2, slot);
    run_ops(20);
    task_op(OP_DROP, 4, slot);
    run_ops(40);
    expect_state("write returned last, read dropped", slot, HELD);
    task_op(OP_WRITE_DONE, 0, slot);
    run_ops(1);
    if (state[slot] == HELD) fail($sformatf("write returned last: slot %0d not freed", slot));
    run_ops(20);
    expect_state("write returned last after the cancel", slot, FREE);
    directed = 1'b0;
    $display("directed write returned last: run");
  endtask

  // FIRST-COPY PART FULL
  // Every slot of the part is recorded and keeps a reference: half keep their write reference
  // alone (their first copy sent, their write given up and its report not yet back), half keep
  // their first copy. One entry is left for the free candidate. Then every reference drops and
  // every slot comes back.
  task automatic case_first_part_full();
    int slots[$];
    int granted_before;
    write_quota(1, FIRST_REFS + 8);
    directed = 1'b1;
    for (int index = 0; index < FIRST_REFS - 1; index++) begin
      granted_before = granted_slots.size();
      task_op(OP_ALLOC, 0, 1);
      run_ops(4);
      if (granted_slots.size() != granted_before + 1) begin
        fail($sformatf("first part full: allocation %0d refused", index));
        break;
      end
      slots.push_back(granted_slots[$]);
      task_op(OP_TAKE, 1, granted_slots[$]);
      if (index % 2 == 0) task_op(OP_DROP, 1, granted_slots[$]);
      run_ops(1);
    end
    run_ops(10);
    if (entries_in_use(FIRST_ENTRY) != slots.size())
      fail($sformatf("first part full: %0d entries in the model for %0d slots",
                     entries_in_use(FIRST_ENTRY), slots.size()));
    foreach (slots[index]) begin
      task_op(OP_RELEASE, index % 4, slots[index]);
      if (index % 2 == 0) task_op(OP_WRITE_DONE, 0, slots[index], 1'b1);
      else task_op(OP_DROP, 1, slots[index], 1'b1);
    end
    run_ops(20);
    foreach (slots[index]) begin
      if (write_ref[slots[index]]) task_op(OP_WRITE_DONE, 0, slots[index]);
    end
    run_ops(40);
    foreach (slots[index]) begin
      if (state[slots[index]] == HELD)
        fail($sformatf("first part full: slot %0d not freed", slots[index]));
    end
    directed = 1'b0;
    $display("directed first-copy part full: %0d slots", slots.size());
  endtask

  task automatic drive_request();
    request_t request;
    int dest = $urandom_range(dest_span - 1);
    s_alloc_valid <= 1'b0;
    request.exact = probe_dest >= 0;
    if (request.exact) begin
      dest = probe_dest;
      probe_dest = -1;
    end
    if (request.exact || $urandom_range(99) < p_alloc) begin
      request.dest = dest;
      request.accept_cycle = since_reset + 1;
      request.quota = quota[dest];
      request.held = held_count[dest];
      request.waiting = waiting_count[dest];
      request.free_slots = free_slots;
      request.write_entries = entries_in_use(WRITE_ENTRY);
      request.quiet_grants = cycle > last_grant_cycle + 8;
      request.quota_stable = cycle > quota_written[dest] + 4;
      requests.push_back(request);
      s_alloc_valid <= 1'b1;
      s_alloc_dest  <= 5'(dest);
    end
  endtask

  task automatic drive_quota();
    int dest;
    int value;
    cfg_dest_we <= 1'b0;
    if (quota_queue.size() > 0) begin
      dest  = quota_queue[0].dest;
      value = quota_queue[0].value;
      void'(quota_queue.pop_front());
    end else if ($urandom_range(999) < p_quota_write) begin
      dest  = $urandom_range(dest_span - 1);
      value = $urandom_range(quota_high, quota_low);
    end else begin
      return;
    end
    quota[dest] = value;
    quota_written[dest] = cycle;
    cfg_dest_we    <= 1'b1;
    cfg_dest_index <= 5'(dest);
    cfg_dest_quota <= 15'(value);
  endtask

  // Outputs are sampled before the edge and inputs change after it. Each process has its own
  // random generator, so this one is seeded here as well.
  int unsigned seed;
  bit          stimulus_seeded = 1'b0;

  always @(posedge clk) begin
    if (!stimulus_seeded) begin
      process::self().srandom(seed);
      stimulus_seeded <= 1'b1;
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST slot_alloc FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
    if (reset_request > 0) begin
      reset_request <= reset_request - 1;
      rst <= reset_request > 1;
      model_reset();
      s_alloc_valid      <= 1'b0;
      cfg_dest_we        <= 1'b0;
      s_cancel_valid     <= 1'b0;
      s_write_done_valid <= 1'b0;
      s_read_ref_valid   <= '0;
      s_release_valid    <= '0;
      s_read_drop_valid  <= '0;
      m_cancel_ready     <= 1'b0;
      since_reset        <= 0;
      if (reset_request == 1) begin
        // request in the first cycle after reset; it must be refused
        requests.push_back('{dest: 0, accept_cycle: 0, quota: 0, held: 0, waiting: 0,
                           free_slots: 0, write_entries: 0, quiet_grants: 0, quota_stable: 0,
                           exact: 0});
        s_alloc_valid <= 1'b1;
        s_alloc_dest  <= 5'd0;
        first_cycle_requests++;
      end
    end else if (!rst) begin
      // fill done rises exactly when the fill of eight slots a cycle has ended
      if (m_fill_done != (since_reset >= FILL_CYCLES)) begin
        fail($sformatf("fill done %0b %0d cycles after reset", m_fill_done, since_reset));
      end
      since_reset <= since_reset + 1;
      prune_grace();
      if (m_alloc_rsp_valid) take_response();
      if (m_cancel_valid && m_cancel_ready) take_cancel();
      if (directed) begin
        drive_directed();
      end else begin
        drive_request();
        drive_quota();
        drive_events();
      end
      m_cancel_ready <= $urandom_range(99) < p_cancel_ready;
      if (free_slots + grants < 0) fail("model underflow");
    end
  end

  // CHECKS AT QUIET POINTS
  function automatic int waiting_total();
    int total = 0;
    foreach (waiting_count[dest]) total += waiting_count[dest];
    return total;
  endfunction

  task automatic quiet(string phase, bit probe = 1'b1);
    p_alloc = 0;
    p_write_done = 0;
    p_cancel = 0;
    p_read_ref = 0;
    p_drop = 0;
    p_release = 0;
    p_quota_write = 0;
    p_cancel_ready = 100;
    repeat (QUIET_CYCLES) @(posedge clk);
    // a cancel backlog drains at one slot per cycle
    for (int waited = 0; waited < NUM_SLOTS && waiting_total() != 0; waited++) @(posedge clk);
    repeat (QUIET_CYCLES) @(posedge clk);
    if (waiting_total() != 0) begin
      fail($sformatf("%s: %0d freed slots never got their timer cancel", phase, waiting_total()));
    end
    foreach (held_count[dest]) begin
      if (m_dest_empty[dest] != (held_count[dest] == 0))
        fail($sformatf("%s: destination %0d empty %0b with %0d held", phase, dest,
                       m_dest_empty[dest], held_count[dest]));
      if (occupancy_of(dest) != held_count[dest]) begin
        fail($sformatf(
             "%s: destination %0d occupancy %0d, model %0d",
             phase,
             dest,
             occupancy_of(
                 dest
             ),
             held_count[dest]
             ));
      end
      if (entries_in_use(
              WRITE_ENTRY
          ) != WRITE_REFS - 1 && m_dest_room[dest] !==
              (held_count[dest] < quota[dest] && free_slots > 0 && entries_in_use(
              WRITE_ENTRY
          ) < WRITE_REFS)) begin
        fail($sformatf(
             "%s: destination %0d room %0b with %0d held, quota %0d, %0d free",
             phase,
             dest,
             m_dest_room[dest],
             held_count[dest],
             quota[dest],
             free_slots
             ));
      end
    end
    // one request per destination in quiet conditions, answered exactly
    for (int dest = 0; probe && dest < dest_span; dest++) begin
      probe_dest = dest;
      repeat (12) @(posedge clk);
    end
  endtask

  // finish every reference and release every slot, then check that all come back
  task automatic drain(string phase);
    p_alloc = 0;
    p_quota_write = 0;
    p_read_ref = 0;
    p_write_done = 60;
    p_cancel = 60;
    p_drop = 60;
    p_release = 80;
    p_combo = 30;
    while (write_pending.size() + cancel_pending.size() + reading.size() + unreleased.size() > 0)
      @(posedge clk);
    quiet(phase, 1'b0);
    if (free_slots != NUM_SLOTS) begin
      fail($sformatf("%s: %0d of %0d slots back in the pool", phase, free_slots, NUM_SLOTS));
    end
  endtask

  task automatic write_quota(int dest, int value);
    quota_queue.push_back('{dest: dest, value: value});
    while (quota_queue.size() > 0) @(posedge clk);
  endtask

  task automatic set_quotas(int low, int high);
    for (int dest = 0; dest < NUM_DESTS; dest++) begin
      quota_queue.push_back('{dest: dest, value: $urandom_range(high, low)});
    end
    while (quota_queue.size() > 0) @(posedge clk);
  endtask

  task automatic wait_fill();
    while (rst || since_reset < FILL_CYCLES + 16) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    reset_request = cycles + 1;
    @(posedge clk);
    while (reset_request != 0) @(posedge clk);
    resets++;
  endtask

  task automatic traffic(int cycles, int alloc, int release_rate, int read_ref, int combo);
    p_alloc = alloc;
    p_write_done = 30;
    p_cancel = 20;
    p_cancel_mark = 8;
    p_read_ref = read_ref;
    p_drop = 15;
    p_release = release_rate;
    p_combo = combo;
    repeat (cycles) @(posedge clk);
  endtask

  // PHASES
  initial begin
    int held_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cfg_dest_we = 1'b0;
    s_alloc_valid = 1'b0;
    s_cancel_valid = 1'b0;
    s_write_done_valid = 1'b0;
    s_release_valid = '0;
    s_read_ref_valid = '0;
    s_read_drop_valid = '0;
    m_cancel_ready = 1'b0;

    // RESET, FIRST-CYCLE REQUEST AND FILL
    do_reset(4);
    p_alloc   = 20;
    dest_span = 4;
    wait_fill();
    p_alloc = 0;
    repeat (4) @(posedge clk);

    // ACK WHILE A READ REFERENCE HOLDS THE SLOT
    set_quotas(200, 2000);
    case_ack_while_read_held();
    quiet("ack while read held");

    // A WRITE REFERENCE HELD IN THE FIRST-COPY PART
    case_write_returned_last();
    quiet("write returned last");
    case_first_part_full();
    quiet("first-copy part full");

    // RANDOM TRAFFIC WITH ROOMY QUOTAS
    dest_span = 8;
    traffic(20000, 40, 15, 10, 40);
    quiet("roomy quotas");

    // QUOTA PRESSURE WITH QUOTA CHANGES UNDER TRAFFIC
    set_quotas(1, 8);
    dest_span = 3;
    quota_low = 0;
    quota_high = 12;
    p_quota_write = 20;
    traffic(20000, 70, 10, 10, 40);
    quiet("quota pressure");
    set_quotas(200, 2000);

    // CANCEL BACKPRESSURE WITH RELEASE BURSTS
    dest_span = 8;
    traffic(6000, 60, 0, 5, 0);
    p_alloc = 0;
    p_cancel_ready = 5;
    traffic(3000, 0, 100, 0, 10);
    p_cancel_ready = 5;
    repeat (1000) @(posedge clk);
    quiet("cancel backpressure");

    drain("drain before exhaustion");

    // POOL EXHAUSTION
    for (int dest = 0; dest < 4; dest++) write_quota(dest, QUOTA_MAX);
    dest_span = 4;
    p_alloc = 100;
    p_write_done = 100;
    p_cancel_mark = 0;
    p_release = 0;
    p_read_ref = 0;
    p_drop = 0;
    p_cancel_ready = 100;
    while (free_slots > 0 && cycle < WATCHDOG_CYCLES) @(posedge clk);
    repeat (200) @(posedge clk);
    held_before = 0;
    foreach (held_count[dest]) held_before += held_count[dest];
    if (held_before != NUM_SLOTS) begin
      fail($sformatf("pool exhaustion: %0d slots held, expected all %0d", held_before, NUM_SLOTS));
    end
    quiet("pool exhausted");
    if (m_dest_room != '0) fail("pool exhausted but a destination shows room");
    drain("drain after exhaustion");

    // RESET IN MID-TRAFFIC
    for (int round = 0; round < 3; round++) begin
      set_quotas(50, 600);
      dest_span = 6;
      traffic($urandom_range(8000, 2000), 50, 20, 10, 40);
      p_cancel_ready = 60;
      traffic($urandom_range(300, 10), 50, 60, 10, 40);
      do_reset($urandom_range(5, 1));
      p_alloc = 30;
      wait_fill();
      set_quotas(50, 600);
      traffic(4000, 50, 20, 10, 40);
      quiet("after reset");
    end

    // FINAL RANDOM MIX AND DRAIN
    set_quotas(20, 300);
    dest_span = 12;
    p_quota_write = 10;
    quota_low = 10;
    quota_high = 300;
    traffic(20000, 60, 20, 15, 50);
    drain("final drain");

    // COVERAGE OF THE SAME-CYCLE CASES
    if (combo_release_drop == 0) fail("no release with a read drop in one cycle");
    if (combo_release_last_drop == 0) fail("no release with the last read drop in one cycle");
    if (combo_release_write_done == 0) fail("no release with a write done in one cycle");
    if (combo_release_take == 0) fail("no release with a read take in one cycle");
    if (combo_take_drop == 0) fail("no read take with a read drop in one cycle");
    if (combo_double_drop == 0) fail("no two drops of one slot in one cycle");
    if (combo_write_done_take == 0) fail("no write done with a read take in one cycle");
    if (fill_refusals == 0) fail("no request refused during the fill");
    if (combo_move == 0) fail("no read take on a slot with a write entry");
    if (combo_two_takes == 0) fail("no two read takes in one cycle");
    if (combo_same_take == 0) fail("no two read takes of one slot in one cycle");
    if (cancels != frees) fail($sformatf("%0d frees but %0d timer cancels", frees, cancels));

    if (probes == 0) fail("no quiet request was checked");
    $display("grants %0d refusals %0d (fill %0d) frees %0d cancels %0d resets %0d probes %0d",
             grants, refusals, fill_refusals, frees, cancels, resets, probes);
    $display("same cycle: release+drop %0d (last %0d) release+write %0d release+take %0d",
             combo_release_drop, combo_release_last_drop, combo_release_write_done,
             combo_release_take);
    $display("same cycle: take+drop %0d double drop %0d write+take %0d", combo_take_drop,
             combo_double_drop, combo_write_done_take);
    $display("takes: moved from a write entry %0d, two lanes %0d, one slot on both lanes %0d",
             combo_move, combo_two_takes, combo_same_take);
    if (failure == "") begin
      $display("TEST slot_alloc PASS");
    end else begin
      $display("TEST slot_alloc FAIL %s", failure);
    end
    $finish;
  end

endmodule
