// Register model, AXI4-Lite manager, event driver and row write monitor of the bru_ctrl test.
package ctrl_env_pkg;
  import bru_regs_pkg::*;

  localparam int PORTS = 4;
  localparam int LINKS = 4;
  localparam int STREAMS = 64;
  localparam int MAX_DESTS = 32;
  localparam int DEST_WORDS = 13;
  localparam int STATUS_W = 8;

  typedef struct packed {
    bit [5:0]  index;
    bit        enable;
    bit [4:0]  dest;
    bit [16:0] quota;
  } stream_row_t;

  typedef struct packed {
    bit [4:0]               index;
    bit [1:0]               port;
    bit [DEST_WORDS*32-1:0] words;
    bit                     restart;
    bit                     parity;
  } dest_row_t;

  // REGISTER MODEL
  // Written from the interface specification: shadow and global values by address,
  // the active rows that the commit checks use, commit and interrupt status, and
  // 64-bit counters keyed by the address of their low half.
  class ctrl_model;
    int num_dests;
    int frame_state_entries;
    int staging_pages;
    int clk_mhz;

    bit [31:0] value[int];
    int table_row[int];

    bit [STATUS_W-1:0] int_status;
    bit [STATUS_W-1:0] err_status;
    bit status_refused;
    bit status_deferred;
    bit [3:0] status_reason;
    bit [1:0] status_kind;
    bit [5:0] status_index;

    bit port_active_enable[PORTS];
    bit [31:0] port_active[PORTS][4];
    bit stream_active_enable[STREAMS];
    bit [16:0] stream_active_quota[STREAMS];
    // staged words per stream as driven into the block, and the charge the staging rule
    // counts for the stream
    bit stream_held[STREAMS];
    bit [16:0] stream_charge[STREAMS];
    bit [31:0] dest_active[MAX_DESTS][DEST_WORDS];
    bit [1:0] dest_active_port[MAX_DESTS];
    bit pending[MAX_DESTS];
    bit [1:0] pending_port[MAX_DESTS];
    // parity of the epoch the server address is used under, and a restart that the loss
    // monitor has neither reported taken nor refused
    bit parity[MAX_DESTS];
    bit restart_open[MAX_DESTS];

    // unit status as driven into the block
    bit fill_done;
    bit [2:0] dest_state[MAX_DESTS];
    bit dest_busy[MAX_DESTS];
    bit [7:0] dest_epoch[MAX_DESTS];
    bit [31:0] dest_base[MAX_DESTS];
    bit [31:0] dest_next[MAX_DESTS];
    bit dest_resolved[MAX_DESTS];
    bit dest_nocopy[MAX_DESTS];

    longint unsigned count[int];

    stream_row_t expected_streams[$];
    dest_row_t expected_dests[$];

    function new(int num_dests, int frame_state_entries, int staging_pages, int clk_mhz);
      this.num_dests = num_dests;
      this.frame_state_entries = frame_state_entries;
      this.staging_pages = staging_pages;
      this.clk_mhz = clk_mhz;
      for (int row = 0; row < BRU_REG_COUNT; row++) table_row[int'(BRU_REG_ADDRESS[row])] = row;
      reset();
    endfunction

    function void reset();
      for (int row = 0; row < BRU_REG_COUNT; row++) begin
        value[int'(BRU_REG_ADDRESS[row])] = BRU_REG_RESET[row];
      end
      value[BRU_GLOBAL_TICK_PRESCALE] = clk_mhz - 1;
      int_status = '0;
      err_status = '0;
      status_refused = 0;
      status_deferred = 0;
      status_reason = '0;
      status_kind = '0;
      status_index = '0;
      for (int port = 0; port < PORTS; port++) begin
        port_active_enable[port] = 0;
        for (int word = 0; word < 4; word++) begin
          port_active[port][word] = BRU_REG_RESET[table_row[BRU_PORT_BASE+word*4]];
        end
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        stream_active_enable[stream] = 0;
        stream_active_quota[stream]  = 17'(BRU_STREAM_QUOTA_BYTES_RESET);
        stream_held[stream] = 0;
        stream_charge[stream] = 0;
      end
      for (int dest = 0; dest < MAX_DESTS; dest++) begin
        for (int word = 0; word < DEST_WORDS; word++) begin
          dest_active[dest][word] = BRU_REG_RESET[table_row[BRU_DEST_BASE+word*4]];
        end
        dest_active_port[dest] = 0;
        pending[dest] = 0;
        pending_port[dest] = 0;
        parity[dest] = 0;
        restart_open[dest] = 0;
      end
      count.delete();
      expected_streams.delete();
      expected_dests.delete();
    endfunction

    // ADDRESS CLASSES
    function bit is_port_row(int address);
      return address >= BRU_PORT_BASE && address < BRU_PORT_BASE + PORTS * BRU_PORT_STRIDE;
    endfunction

    function bit is_stream_row(int address);
      return address >= BRU_STREAM_BASE && address < BRU_STREAM_BASE + STREAMS * BRU_STREAM_STRIDE;
    endfunction

    function bit is_dest_row(int address);
      return address >= BRU_DEST_BASE && address < BRU_DEST_BASE + MAX_DESTS * BRU_DEST_STRIDE;
    endfunction

    function int dest_of(int address);
      return (address - BRU_DEST_BASE) / BRU_DEST_STRIDE;
    endfunction

    function int dest_word_of(int address);
      return ((address - BRU_DEST_BASE) % BRU_DEST_STRIDE) / 4;
    endfunction

    function bit in_table(int address);
      if (!table_row.exists(address)) return 0;
      if (is_dest_row(address) && dest_of(address) >= num_dests) return 0;
      return 1;
    endfunction

    function bit [31:0] field(int address, bit [31:0] mask, int lsb);
      return (value[address] & mask) >> lsb;
    endfunction

    function bit [31:0] shadow_dest(int dest, int word);
      return value[BRU_DEST_BASE+dest*BRU_DEST_STRIDE+word*4];
    endfunction

    function bit any_dest_active();
      for (int dest = 0; dest < num_dests; dest++) if (dest_state[dest] != 0) return 1;
      return 0;
    endfunction

    // READ EXPECTATION
    // known is clear for live values that the model does not predict.
    function bit [31:0] read_expect(int address, output bit known);
      int dest;
      int word;
      bit [31:0] data;
      known   = 1;
      address = address & 'hfffc;
      if (address == BRU_GLOBAL_TIME_US) begin
        known = 0;
        return 0;
      end
      if (address == BRU_GLOBAL_STATUS) return 32'(fill_done);
      if (address == BRU_GLOBAL_INT_STATUS) return 32'(int_status);
      if (address == BRU_GLOBAL_ERR_STATUS) return 32'(err_status);
      if (address == BRU_GLOBAL_COMMIT) return 0;
      if (address == BRU_GLOBAL_COMMIT_STATUS) begin
        data = 0;
        data[BRU_GLOBAL_COMMIT_STATUS_REFUSED_LSB] = status_refused;
        data[BRU_GLOBAL_COMMIT_STATUS_DEFERRED_LSB] = status_deferred && status_index < 32 &&
            pending[status_index];
        data |= 32'(status_reason) << BRU_GLOBAL_COMMIT_STATUS_REASON_LSB;
        data |= 32'(status_kind) << BRU_GLOBAL_COMMIT_STATUS_KIND_LSB;
        data |= 32'(status_index) << BRU_GLOBAL_COMMIT_STATUS_INDEX_LSB;
        return data;
      end
      if (is_dest_row(address)) begin
        dest = dest_of(address);
        word = dest_word_of(address);
        if (dest >= num_dests) return 0;
        if (address - dest * BRU_DEST_STRIDE == BRU_DEST_STATUS) begin
          data = 32'(dest_state[dest]);
          data[BRU_DEST_STATUS_RESOLVED_LSB] = dest_resolved[dest];
          data[BRU_DEST_STATUS_PORT_PENDING_LSB] = pending[dest];
          data[BRU_DEST_STATUS_NOCOPY_LSB] = dest_nocopy[dest];
          data |= 32'(dest_epoch[dest]) << BRU_DEST_STATUS_EPOCH_LSB;
          return data;
        end
        if (address - dest * BRU_DEST_STRIDE == BRU_DEST_SEQ_BASE) return dest_base[dest];
        if (address - dest * BRU_DEST_STRIDE == BRU_DEST_SEQ_NEXT) return dest_next[dest];
      end
      if (table_row.exists(address)) return value[address];
      return 0;
    endfunction

    // WRITES
    // Returns the response; commits and checked writes update the status here.
    function bit [1:0] write(int address, bit [31:0] data, bit [3:0] strobe);
      int row;
      address = address & 'hfffc;
      if (strobe != 4'hf) return 2'b10;
      if (!in_table(address)) return 2'b00;
      row = table_row[address];
      case (address)
        BRU_GLOBAL_INT_STATUS: int_status &= ~data[STATUS_W-1:0];
        BRU_GLOBAL_ERR_STATUS: err_status &= ~data[STATUS_W-1:0];
        BRU_GLOBAL_COMMIT:
        commit(int'((data & BRU_GLOBAL_COMMIT_KIND_MASK) >> BRU_GLOBAL_COMMIT_KIND_LSB),
               int'((data & BRU_GLOBAL_COMMIT_INDEX_MASK) >> BRU_GLOBAL_COMMIT_INDEX_LSB));
        BRU_GLOBAL_PAYLOAD_SIZE, BRU_GLOBAL_SLOT_SIZE, BRU_GLOBAL_DRAM_BASE_LO,
            BRU_GLOBAL_DRAM_BASE_HI, BRU_GLOBAL_MEM_WEIGHT:
        checked_write(address, data);
        default:
        value[address] = (value[address] & ~BRU_REG_WRITE_MASK[row]) |
            (data & BRU_REG_WRITE_MASK[row]);
      endcase
      return 2'b00;
    endfunction

    function void set_status(bit refused, int reason, int kind, int index, bit deferred);
      status_refused = refused;
      status_reason = 4'(reason);
      status_kind = 2'(kind);
      status_index = 6'(index);
      status_deferred = deferred;
      if (refused) int_status[BRU_GLOBAL_INT_STATUS_REFUSED_LSB] = 1;
    endfunction

    function int global_reason(int address, bit [31:0] data);
      int payload = int'(field(BRU_GLOBAL_PAYLOAD_SIZE, BRU_GLOBAL_PAYLOAD_SIZE_SIZE_MASK, 0));
      int slot = int'(field(BRU_GLOBAL_SLOT_SIZE, BRU_GLOBAL_SLOT_SIZE_LOG2_MASK, 0));
      bit busy = value[BRU_GLOBAL_CTRL][0] || any_dest_active();
      int size;
      case (address)
        BRU_GLOBAL_PAYLOAD_SIZE: begin
          size = int'(data & BRU_GLOBAL_PAYLOAD_SIZE_SIZE_MASK);
          if (size < 64 || size > 8940) return BRU_REFUSE_PAYLOAD_RANGE;
          if (size + 32 > (1 << slot)) return BRU_REFUSE_PAYLOAD_SLOT;
        end
        BRU_GLOBAL_SLOT_SIZE: begin
          slot = int'(data & BRU_GLOBAL_SLOT_SIZE_LOG2_MASK);
          if (payload + 32 > (1 << slot)) return BRU_REFUSE_PAYLOAD_SLOT;
          if (slot < 11 || slot > 14) return BRU_REFUSE_SLOT_RANGE;
          if (busy) return BRU_REFUSE_TRAFFIC;
        end
        BRU_GLOBAL_DRAM_BASE_LO, BRU_GLOBAL_DRAM_BASE_HI: begin
          if (busy) return BRU_REFUSE_TRAFFIC;
        end
        default: begin
          if ((data & BRU_GLOBAL_MEM_WEIGHT_WRITE_MASK) == 0 ||
              (data & BRU_GLOBAL_MEM_WEIGHT_READ_MASK) == 0) begin
            return BRU_REFUSE_ZERO_WEIGHT;
          end
        end
      endcase
      return BRU_REFUSE_NONE;
    endfunction

    function void checked_write(int address, bit [31:0] data);
      int reason = global_reason(address, data);
      int row = table_row[address];
      if (reason == BRU_REFUSE_NONE) begin
        value[address] = data & BRU_REG_WRITE_MASK[row];
      end
      set_status(reason != BRU_REFUSE_NONE, reason, BRU_COMMIT_KIND_GLOBAL, (address & 'hff) / 4,
                 0);
    endfunction

    // COMMITS
    function bit dest_uses_port(int dest, int port);
      return dest_active[dest][0][BRU_DEST_CTRL_ENABLE_LSB] &&
          (dest_active_port[dest] == port || (pending[dest] && pending_port[dest] == port));
    endfunction

    function void commit(int kind, int index);
      int reason = BRU_REFUSE_NONE;
      bit deferred = 0;
      if (kind == BRU_COMMIT_KIND_GLOBAL) return;
      case (kind)
        BRU_COMMIT_KIND_PORT: reason = port_commit(index);
        BRU_COMMIT_KIND_STREAM: reason = stream_commit(index);
        default: reason = dest_commit(index, deferred);
      endcase
      set_status(reason != BRU_REFUSE_NONE, reason, kind, index, deferred);
    endfunction

    function int port_commit(int index);
      bit [31:0] words[4];
      bit enable;
      if (index >= PORTS) return BRU_REFUSE_INDEX_RANGE;
      for (int word = 0; word < 4; word++) begin
        words[word] = value[BRU_PORT_BASE+index*BRU_PORT_STRIDE+word*4];
      end
      enable = words[0][BRU_PORT_CTRL_ENABLE_LSB];
      if (!enable) begin
        for (int dest = 0; dest < num_dests; dest++) begin
          if (dest_uses_port(dest, index)) return BRU_REFUSE_PORT_DISABLED;
        end
      end
      port_active_enable[index] = enable;
      for (int word = 0; word < 4; word++) port_active[index][word] = words[word];
      return BRU_REFUSE_NONE;
    endfunction

    // A stream counts in its link's sum while it is enabled or holds staged words. Its charge
    // is its QUOTA while empty (zero while disabled) and only rises while it holds words. A
    // stream that a commit disables still counts 512 bytes in the check of that commit.
    function bit [16:0] stream_effective(int stream);
      return stream_active_enable[stream] ? stream_active_quota[stream] : 17'd0;
    endfunction

    function void set_held(int stream, bit held);
      stream_held[stream] = held;
      if (!held) stream_charge[stream] = stream_effective(stream);
    endfunction

    function int stream_commit(int index);
      bit [31:0] ctrl = value[BRU_STREAM_CTRL+index*BRU_STREAM_STRIDE];
      bit [31:0] quota_word = value[BRU_STREAM_QUOTA+index*BRU_STREAM_STRIDE];
      bit enable = ctrl[BRU_STREAM_CTRL_ENABLE_LSB];
      int dest = int'((ctrl & BRU_STREAM_CTRL_DEST_MASK) >> BRU_STREAM_CTRL_DEST_LSB);
      int quota = int'(quota_word & BRU_STREAM_QUOTA_BYTES_MASK);
      int link = index / 16;
      int effective = enable ? quota : 0;
      int charge = effective;
      longint sum = 0;
      stream_row_t row;
      if (dest >= num_dests) return BRU_REFUSE_INDEX_RANGE;
      if (stream_held[index] && int'(stream_charge[index]) > effective) begin
        charge = int'(stream_charge[index]);
      end
      for (int stream = link * 16; stream < link * 16 + 16; stream++) begin
        if (stream == index) begin
          if (enable || stream_held[stream] || stream_active_enable[stream]) sum += charge + 512;
        end else if (stream_active_enable[stream] || stream_held[stream]) begin
          sum += stream_charge[stream] + 512;
        end
      end
      if (sum > staging_pages * 256) return BRU_REFUSE_QUOTA_SUM;
      if (enable && quota < stream_need()) return BRU_REFUSE_STREAM_QUOTA;
      stream_active_enable[index] = enable;
      stream_active_quota[index] = 17'(quota);
      stream_charge[index] = 17'(charge);
      row.index = 6'(index);
      row.enable = enable;
      row.dest = 5'(dest);
      row.quota = 17'(quota);
      expected_streams.push_back(row);
      return BRU_REFUSE_NONE;
    endfunction

    // An enabled stream's quota must hold a frame, the part words, the skid and the hysteresis.
    function int stream_need();
      return int'(field(BRU_GLOBAL_PAYLOAD_SIZE, BRU_GLOBAL_PAYLOAD_SIZE_SIZE_MASK, 0)) + 16 +
          int'(field(BRU_GLOBAL_SKID, BRU_GLOBAL_SKID_BYTES_MASK, 0)) +
          int'(field(BRU_GLOBAL_XOFF_HYSTERESIS, BRU_GLOBAL_XOFF_HYSTERESIS_BYTES_MASK, 0));
    endfunction

    function int dest_commit(int index, output bit deferred);
      bit [31:0] words[DEST_WORDS];
      bit enable;
      int port;
      int base;
      int log2;
      int size;
      int limit;
      int rto_min;
      int rto_max;
      dest_row_t row;
      deferred = 0;
      if (index >= num_dests) return BRU_REFUSE_INDEX_RANGE;
      for (int word = 0; word < DEST_WORDS; word++) words[word] = shadow_dest(index, word);
      enable = words[0][BRU_DEST_CTRL_ENABLE_LSB];
      port = int'((words[0] & BRU_DEST_CTRL_PORT_MASK) >> BRU_DEST_CTRL_PORT_LSB);
      base = int'((words[7] & BRU_DEST_REGION_BASE_MASK) >> BRU_DEST_REGION_BASE_LSB);
      log2 = int'((words[7] & BRU_DEST_REGION_LOG2_MASK) >> BRU_DEST_REGION_LOG2_LSB);
      size = 1 << log2;
      limit = int'((words[8] & BRU_DEST_WINDOW_LIMIT_MASK) >> BRU_DEST_WINDOW_LIMIT_LSB);
      rto_min = int'((words[10] & BRU_DEST_RTO_MIN_MASK) >> BRU_DEST_RTO_MIN_LSB);
      rto_max = int'((words[10] & BRU_DEST_RTO_MAX_MASK) >> BRU_DEST_RTO_MAX_LSB);
      if (limit == 0 || limit > size) return BRU_REFUSE_WINDOW_LIMIT;
      if (log2 < 6 || log2 > 12 || base % size != 0 || base + size > frame_state_entries) begin
        return BRU_REFUSE_REGION_RANGE;
      end
      if ((words[7] != dest_active[index][7] && dest_state[index] != BRU_DEST_STATE_DISABLED) ||
          (enable && dest_state[index] == BRU_DEST_STATE_DRAINING)) begin
        return BRU_REFUSE_DEST_BUSY;
      end
      if (rto_min == 0 || rto_min > rto_max) return BRU_REFUSE_TIMEOUT_RANGE;
      if ((words[11] & BRU_DEST_WEIGHT_WEIGHT_MASK) == 0 ||
          (words[6] & BRU_DEST_STANDBY_MAC_HI_RETX_RATE_MASK) == 0) begin
        return BRU_REFUSE_ZERO_WEIGHT;
      end
      if (enable && !port_active_enable[port]) return BRU_REFUSE_PORT_DISABLED;
      if (enable && dest_state[index] == BRU_DEST_STATE_DISABLED &&
          ((words[0] & BRU_DEST_CTRL_EPOCH_MASK) >> BRU_DEST_CTRL_EPOCH_LSB) == dest_epoch[index]) begin
        return BRU_REFUSE_EPOCH_REUSED;
      end
      deferred = port != dest_active_port[index] && dest_busy[index];
      // A session start takes the parity of the row's epoch. A commit with ENABLE on a HALTED
      // destination is a restart under the next epoch, counted once until the loss monitor
      // reports the restart taken or refused.
      row.restart = 0;
      if (enable && dest_state[index] == BRU_DEST_STATE_DISABLED) begin
        parity[index] = words[0][BRU_DEST_CTRL_EPOCH_LSB];
        restart_open[index] = 0;
      end else if (enable && dest_state[index] == BRU_DEST_STATE_HALTED) begin
        if (!restart_open[index]) parity[index] = !parity[index];
        restart_open[index] = 1;
        row.restart = 1;
      end else begin
        restart_open[index] = 0;
      end
      row.parity = parity[index];
      for (int word = 0; word < DEST_WORDS; word++) dest_active[index][word] = words[word];
      dest_active_port[index] = deferred ? dest_active_port[index] : 2'(port);
      pending[index] = deferred;
      pending_port[index] = 2'(port);
      row.index = 5'(index);
      row.port = dest_active_port[index];
      for (int word = 0; word < DEST_WORDS; word++) row.words[word*32+:32] = words[word];
      row.words[BRU_DEST_CTRL_PORT_LSB+:2] = row.port;
      expected_dests.push_back(row);
      return BRU_REFUSE_NONE;
    endfunction

    // A deferred port change applies once its destination has nothing outstanding.
    function void apply_move(int dest);
      dest_row_t row;
      if (!pending[dest] || dest_busy[dest]) return;
      dest_active_port[dest] = pending_port[dest];
      pending[dest] = 0;
      row.restart = restart_open[dest];
      row.parity = parity[dest];
      row.index = 5'(dest);
      row.port = dest_active_port[dest];
      for (int word = 0; word < DEST_WORDS; word++)
      row.words[word*32+:32] = dest_active[dest][word];
      row.words[BRU_DEST_CTRL_PORT_LSB+:2] = row.port;
      expected_dests.push_back(row);
    endfunction

    // The loss monitor reports a restart taken or refuses its row, which ends the restart.
    function void restart_end(int dest);
      restart_open[dest] = 0;
    endfunction

    // The active standby address becomes the server address in both copies, and the
    // swapped active row is written to the units under the next parity. A commit that takes
    // the swap writes its own row instead (with_row clear). A pulse of a destination whose
    // ENABLE is clear is dropped. One that finds a restart outstanding writes the active row
    // again as a restart under the next parity, with no swap.
    function void failover(int dest, bit with_row = 1);
      dest_row_t row;
      bit [31:0] udp = shadow_dest(dest, 3) & BRU_DEST_SERVER_MAC_HI_UDP_PORT_MASK;
      bit [31:0] standby_mac_hi = dest_active[dest][6] & BRU_DEST_STANDBY_MAC_HI_MAC_MASK;
      int address = BRU_DEST_BASE + dest * BRU_DEST_STRIDE;
      if (!dest_active[dest][0][BRU_DEST_CTRL_ENABLE_LSB]) return;
      parity[dest] = !parity[dest];
      row.index = 5'(dest);
      row.port = dest_active_port[dest];
      row.parity = parity[dest];
      if (restart_open[dest]) begin
        row.restart = 1;
        for (int word = 0; word < DEST_WORDS; word++)
        row.words[word*32+:32] = dest_active[dest][word];
        row.words[BRU_DEST_CTRL_PORT_LSB+:2] = row.port;
        if (with_row) expected_dests.push_back(row);
        return;
      end
      row.restart = 0;
      value[address] = value[address] & ~BRU_DEST_CTRL_STANDBY_VALID_MASK;
      value[address+4] = dest_active[dest][4];
      value[address+8] = dest_active[dest][5];
      value[address+12] = udp | standby_mac_hi;
      dest_active[dest][3] = (dest_active[dest][3] & BRU_DEST_SERVER_MAC_HI_UDP_PORT_MASK) |
          standby_mac_hi;
      dest_active[dest][0] = dest_active[dest][0] & ~BRU_DEST_CTRL_STANDBY_VALID_MASK;
      dest_active[dest][1] = dest_active[dest][4];
      dest_active[dest][2] = dest_active[dest][5];
      for (int word = 0; word < DEST_WORDS; word++)
      row.words[word*32+:32] = dest_active[dest][word];
      row.words[BRU_DEST_CTRL_PORT_LSB+:2] = row.port;
      if (with_row) expected_dests.push_back(row);
    endfunction

    // COUNTERS
    function void add(int address, longint unsigned amount);
      if (!count.exists(address)) count[address] = 0;
      count[address] += amount;
    endfunction

    function longint unsigned counter(int address);
      return count.exists(address) ? count[address] : 0;
    endfunction
  endclass

  // ENVIRONMENT
  class ctrl_env;
    virtual ctrl_if vif;
    ctrl_model model;
    string name;
    int errors = 0;
    string first_error = "";
    int gap_max = 3;

    // event traffic
    bit traffic_on = 0;
    bit driving = 0;
    int traffic_percent = 20;
    bit [31:0] nocopy_seen;  // halted bits of the tracker at the last edge
    bit bytes_only = 0;
    int port_busy[PORTS];

    stream_row_t seen_streams[$];
    dest_row_t seen_dests[$];


    function new(virtual ctrl_if vif, ctrl_model model, string name);
      this.vif   = vif;
      this.model = model;
      this.name  = name;
    endfunction

    function void error(string message);
      errors++;
      $display("%0t %s: %s", $time, name, message);
      if (first_error == "") first_error = {name, ": ", message};
    endfunction

    task automatic clear_inputs();
      vif.awvalid <= 0;
      vif.wvalid <= 0;
      vif.bready <= 0;
      vif.arvalid <= 0;
      vif.rready <= 0;
      vif.awaddr <= '0;
      vif.wdata <= '0;
      vif.wstrb <= '0;
      vif.araddr <= '0;
      vif.fill_done <= 0;
      vif.dest_state <= '0;
      vif.dest_busy <= '0;
      vif.stream_held <= '0;
      vif.dest_epoch <= '0;
      vif.dest_base <= '0;
      vif.dest_next <= '0;
      vif.dest_resolved <= '0;
      vif.dest_nocopy <= '0;
      vif.failover_valid <= 0;
      vif.failover_dest <= '0;
      vif.restart_taken_valid <= 0;
      vif.restart_taken_dest <= '0;
      vif.restart_refused_valid <= 0;
      vif.restart_refused_dest <= '0;
      quiet_events();
    endtask

    task automatic quiet_events();
      vif.link_event <= '0;
      vif.link_truncated <= '0;
      vif.link_disabled_beat <= '0;
      vif.link_framing_error <= '0;
      vif.link_tuser_error <= '0;
      vif.link_quota_overrun <= '0;
      vif.link_staging_full <= '0;
      vif.port_frame <= '0;
      vif.port_bytes <= '0;
      vif.port_retx <= '0;
      vif.port_dest <= '0;
      vif.port_ack <= '0;
      vif.port_ack_dropped <= '0;
      vif.port_junk <= '0;
      vif.port_bad_checksum <= '0;
      vif.port_filtered <= '0;
      vif.dest_frame <= 0;
      vif.dest_frame_index <= '0;
      vif.dest_ack <= 0;
      vif.dest_ack_ignored <= 0;
      vif.dest_ack_index <= '0;
      vif.dest_expiry <= 0;
      vif.dest_expiry_index <= '0;
      vif.write_retry <= 0;
      vif.read_error <= 0;
      vif.expire_dropped <= 0;
      vif.write_fail <= 0;
      vif.read_fail <= 0;
      vif.unexpected <= 0;
      vif.failover_event <= 0;
      vif.halted_event <= 0;
      vif.dest_backoff <= 0;
      vif.dest_backoff_index <= '0;
      vif.arp_request <= 0;
      vif.arp_reply <= 0;
      vif.arp_answered <= 0;
      vif.arp_limited <= 0;
      vif.arp_fail <= 0;
      vif.arp_fail_index <= '0;
      vif.late_expiry <= 0;
    endtask

    // COUNTER ADDRESSES
    function int link_counter(int link, int counter);
      return BRU_STAT_LINK_BASE + link * BRU_STAT_LINK_STRIDE + counter * 8;
    endfunction

    function int port_counter(int port, int counter);
      return BRU_STAT_PORT_BASE + port * BRU_STAT_PORT_STRIDE + counter * 8;
    endfunction

    function int dest_counter(int dest, int counter);
      return BRU_STAT_DEST_BASE + dest * BRU_STAT_DEST_STRIDE + counter * 8;
    endfunction

    // Counts the pulses that the block samples at this edge, as the register map
    // defines each counter.
    function void count_events();
      for (int link = 0; link < LINKS; link++) begin
        if (vif.link_event[link]) model.add(link_counter(link, 0), 1);
        if (vif.link_truncated[link]) model.add(link_counter(link, 1), 1);
        if (vif.link_disabled_beat[link]) model.add(link_counter(link, 2), 1);
        if (vif.link_framing_error[link]) model.add(link_counter(link, 3), 1);
        if (vif.link_tuser_error[link]) model.add(link_counter(link, 4), 1);
      end
      for (int port = 0; port < PORTS; port++) begin
        if (vif.port_frame[port]) begin
          model.add(port_counter(port, 0), 1);
          model.add(port_counter(port, 1), vif.port_bytes[port*14+:14]);
        end
        if (vif.port_retx[port]) begin
          model.add(port_counter(port, 2), 1);
          model.add(dest_counter(vif.port_dest[port*5+:5], 1), 1);
        end
        if (vif.port_ack[port]) model.add(port_counter(port, 3), 1);
        if (vif.port_ack_dropped[port]) model.add(port_counter(port, 4), 1);
        if (vif.port_junk[port]) model.add(port_counter(port, 5), 1);
        if (vif.port_bad_checksum[port]) model.add(port_counter(port, 6), 1);
        if (vif.port_filtered[port]) model.add(port_counter(port, 7), 1);
      end
      if (vif.dest_frame) model.add(dest_counter(vif.dest_frame_index, 0), 1);
      if (vif.dest_ack) model.add(dest_counter(vif.dest_ack_index, 2), 1);
      if (vif.dest_ack_ignored) model.add(dest_counter(vif.dest_ack_index, 3), 1);
      if (vif.dest_expiry) model.add(dest_counter(vif.dest_expiry_index, 4), 1);
      if (vif.write_retry) model.add(BRU_STAT_GLOBAL_DRAM_WRITE_RETRY_LO, 1);
      if (vif.write_fail) model.add(BRU_STAT_GLOBAL_DRAM_WRITE_FAIL_LO, 1);
      if (vif.read_error) model.add(BRU_STAT_GLOBAL_DRAM_READ_ERROR_LO, 1);
      if (vif.unexpected) model.add(BRU_STAT_GLOBAL_DRAM_UNEXPECTED_LO, 1);
      if (vif.expire_dropped) model.add(BRU_STAT_GLOBAL_EXPIRE_DROPPED_LO, 1);
      if (vif.failover_event) model.add(BRU_STAT_GLOBAL_DEAD_REPORTS_LO, 1);
      if (vif.failover_valid) begin
        model.add(BRU_STAT_GLOBAL_FAILOVERS_LO, 1);
        model.add(dest_counter(vif.failover_dest, 6), 1);
      end
      if (vif.halted_event) model.add(BRU_STAT_GLOBAL_HALTS_LO, 1);
      if (vif.dest_backoff) begin
        model.add(BRU_STAT_GLOBAL_BACKOFFS_LO, 1);
        model.add(dest_counter(vif.dest_backoff_index, 5), 1);
      end
      if (vif.late_expiry) model.add(BRU_STAT_GLOBAL_LATE_EXPIRIES_LO, 1);
      if (vif.arp_request) model.add(BRU_STAT_GLOBAL_ARP_REQUESTS_LO, 1);
      if (vif.arp_reply) model.add(BRU_STAT_GLOBAL_ARP_REPLIES_LO, 1);
      if (vif.arp_answered) model.add(BRU_STAT_GLOBAL_ARP_ANSWERED_LO, 1);
      if (vif.arp_limited) model.add(BRU_STAT_GLOBAL_ARP_LIMITED_LO, 1);
      if (vif.arp_fail) begin
        model.add(BRU_STAT_GLOBAL_ARP_FAILURES_LO, 1);
        model.add(dest_counter(vif.arp_fail_index, 7), 1);
      end
      if (vif.dest_expiry) model.add(BRU_STAT_GLOBAL_EXPIRIES_LO, 1);
      // status bits
      if (|vif.link_framing_error) model.err_status[BRU_GLOBAL_ERR_STATUS_FRAMING_LSB] = 1;
      if (|vif.link_quota_overrun) model.err_status[BRU_GLOBAL_ERR_STATUS_QUOTA_OVERRUN_LSB] = 1;
      if (|vif.link_staging_full) model.err_status[BRU_GLOBAL_ERR_STATUS_STAGING_FULL_LSB] = 1;
      if (vif.write_fail) model.err_status[BRU_GLOBAL_ERR_STATUS_WRITE_FAIL_LSB] = 1;
      if (vif.read_fail) model.err_status[BRU_GLOBAL_ERR_STATUS_READ_FAIL_LSB] = 1;
      if (vif.unexpected) model.err_status[BRU_GLOBAL_ERR_STATUS_UNEXPECTED_LSB] = 1;
      if (vif.arp_fail) model.err_status[BRU_GLOBAL_ERR_STATUS_ARP_FAIL_LSB] = 1;
      if (vif.late_expiry) model.err_status[BRU_GLOBAL_ERR_STATUS_LATE_EXPIRY_LSB] = 1;
      if (|vif.link_framing_error || |vif.link_quota_overrun || |vif.link_staging_full ||
          vif.write_fail || vif.read_fail || vif.unexpected || vif.arp_fail ||
          vif.late_expiry) begin
        model.int_status[BRU_GLOBAL_INT_STATUS_ERROR_LSB] = 1;
      end
      if (|vif.link_truncated) model.int_status[BRU_GLOBAL_INT_STATUS_TRUNCATED_LSB] = 1;
      if (|vif.link_disabled_beat) model.int_status[BRU_GLOBAL_INT_STATUS_DISABLED_BEAT_LSB] = 1;
      if (vif.failover_event) model.int_status[BRU_GLOBAL_INT_STATUS_FAILOVER_LSB] = 1;
      if (vif.halted_event) model.int_status[BRU_GLOBAL_INT_STATUS_HALTED_LSB] = 1;
      // the tracker's own halts, seen as a rise of a halted bit
      if (|(vif.dest_nocopy & ~nocopy_seen)) model.int_status[BRU_GLOBAL_INT_STATUS_HALTED_LSB] = 1;
      nocopy_seen = vif.dest_nocopy;
      if (vif.dest_backoff) model.int_status[BRU_GLOBAL_INT_STATUS_BACKOFF_LSB] = 1;
      if (vif.arp_reply) model.int_status[BRU_GLOBAL_INT_STATUS_ARP_RESOLVED_LSB] = 1;
    endfunction

    function bit chance();
      return $urandom_range(99) < traffic_percent;
    endfunction

    // Random pulses on every source. A port sends at most eight bytes per cycle
    // on average, so a frame of n bytes keeps its port quiet for n/8 cycles.
    task automatic drive_events();
      bit [ 3:0] frame = '0;
      bit [55:0] bytes = '0;
      for (int port = 0; port < PORTS; port++) begin
        if (port_busy[port] > 0) begin
          port_busy[port]--;
        end else if (chance()) begin
          int length = (bytes_only || $urandom_range(
              3
          ) == 0) ? $urandom_range(
              16383, 8000
          ) : $urandom_range(
              1600, 60
          );
          frame[port] = 1;
          bytes[port*14+:14] = 14'(length);
          port_busy[port] = length / 8;
        end
      end
      vif.port_frame <= frame;
      vif.port_bytes <= bytes;
      if (bytes_only) return;
      vif.link_event <= {chance(), chance(), chance(), chance()};
      vif.link_truncated <= {chance(), chance(), chance(), chance()};
      vif.link_disabled_beat <= {chance(), chance(), chance(), chance()};
      vif.link_framing_error <= {chance(), chance(), chance(), chance()};
      vif.link_tuser_error <= {chance(), chance(), chance(), chance()};
      vif.port_retx <= {chance(), chance(), chance(), chance()};
      vif.port_dest <= {
        5'($urandom_range(3)), 5'($urandom_range(3)), 5'($urandom_range(3)), 5'($urandom)
      };
      vif.port_ack <= {chance(), chance(), chance(), chance()};
      vif.port_ack_dropped <= {chance(), chance(), chance(), chance()};
      vif.port_junk <= {chance(), chance(), chance(), chance()};
      vif.port_bad_checksum <= {chance(), chance(), chance(), chance()};
      vif.port_filtered <= {chance(), chance(), chance(), chance()};
      vif.dest_frame <= chance();
      vif.dest_frame_index <= 5'($urandom);
      vif.dest_ack <= chance();
      vif.dest_ack_ignored <= chance();
      vif.dest_ack_index <= 5'($urandom_range(3));
      vif.dest_expiry <= chance();
      vif.dest_expiry_index <= 5'($urandom_range(1));
      vif.write_retry <= chance();
      vif.read_error <= chance();
      vif.expire_dropped <= chance();
      vif.write_fail <= chance();
      vif.unexpected <= chance();
      vif.failover_event <= chance();
      vif.halted_event <= chance();
      vif.dest_backoff <= chance();
      vif.dest_backoff_index <= 5'($urandom_range(3));
      vif.arp_request <= chance();
      vif.arp_reply <= chance();
      vif.arp_answered <= chance();
      vif.arp_limited <= chance();
      vif.arp_fail <= chance();
      vif.arp_fail_index <= 5'($urandom_range(3));
      vif.late_expiry <= chance();
    endtask

    // MONITOR AND DRIVER
    // Runs every cycle: keeps the counter model in step with the pulses the block
    // samples, records row writes and drives the next cycle's pulses.
    task automatic run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst) begin
          model.count.delete();
          model.int_status = '0;
          model.err_status = '0;
          nocopy_seen = '0;
          seen_streams.delete();
          seen_dests.delete();
          foreach (port_busy[port]) port_busy[port] = 0;
        end else begin
          count_events();
          if (vif.stream_we) begin
            seen_streams.push_back('{vif.stream_index, vif.stream_enable, vif.stream_dest,
                                   vif.stream_quota});
          end
          if (vif.dest_we) seen_dests.push_back(dest_row());
        end
        // Tests drive single pulses themselves while the random traffic is off.
        if (traffic_on) begin
          drive_events();
          driving = 1;
        end else if (driving) begin
          quiet_events();
          driving = 0;
          foreach (port_busy[port]) port_busy[port] = 0;
        end
      end
    endtask

    function dest_row_t dest_row();
      dest_row_t row;
      bit [31:0] words[DEST_WORDS];
      foreach (words[word]) words[word] = 0;
      words[0][BRU_DEST_CTRL_ENABLE_LSB] = vif.dest_enable;
      words[0][BRU_DEST_CTRL_STANDBY_VALID_LSB] = vif.dest_standby_valid;
      words[0] |= 32'(vif.dest_port) << BRU_DEST_CTRL_PORT_LSB;
      words[0] |= 32'(vif.dest_retry_limit) << BRU_DEST_CTRL_RETRY_LIMIT_LSB;
      words[0] |= 32'(vif.dest_backoff_cap) << BRU_DEST_CTRL_BACKOFF_CAP_LSB;
      words[0] |= 32'(vif.dest_row_epoch) << BRU_DEST_CTRL_EPOCH_LSB;
      words[1]  = vif.dest_server_ip;
      words[2]  = vif.dest_server_mac[31:0];
      words[3]  = {vif.dest_server_udp, vif.dest_server_mac[47:32]};
      words[4]  = vif.dest_standby_ip;
      words[5]  = vif.dest_standby_mac[31:0];
      words[6]  = {vif.dest_retx_rate, vif.dest_standby_mac[47:32]};
      words[7]  = {12'h0, vif.dest_region_log2, 2'b00, vif.dest_region_base};
      words[8]  = {1'b0, vif.dest_quota, 3'b000, vif.dest_window_limit};
      words[9]  = vif.dest_start_seq;
      words[10] = {vif.dest_rto_max, vif.dest_rto_min};
      words[11] = {vif.dest_loss_dead, vif.dest_loss_backoff, 8'h0, vif.dest_weight};
      words[12] = {vif.dest_intake_burst, vif.dest_intake_rate};
      row.index = vif.dest_index;
      row.port  = vif.dest_port;
      row.restart = vif.dest_restart;
      row.parity = vif.dest_server_parity;
      foreach (words[word]) row.words[word*32+:32] = words[word];
      return row;
    endfunction

    // AXI4-LITE MANAGER
    // Address and data go out in either order with random gaps, and the response
    // is taken after a random delay.
    task automatic write(int address, bit [31:0] data, bit [3:0] strobe, output bit [1:0] resp);
      int address_gap = $urandom_range(gap_max);
      int data_gap = $urandom_range(gap_max);
      bit address_done = 0;
      bit data_done = 0;
      int waited = 0;
      while (!(address_done && data_done)) begin
        if (!address_done && address_gap == 0) begin
          vif.awvalid <= 1;
          vif.awaddr  <= 16'(address);
        end
        if (!data_done && data_gap == 0) begin
          vif.wvalid <= 1;
          vif.wdata  <= data;
          vif.wstrb  <= strobe;
        end
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready) begin
          address_done = 1;
          vif.awvalid <= 0;
        end
        if (vif.wvalid && vif.wready) begin
          data_done = 1;
          vif.wvalid <= 0;
        end
        if (address_gap > 0) address_gap--;
        if (data_gap > 0) data_gap--;
        if (++waited > 2000) begin
          error($sformatf("write %04h never accepted", address));
          vif.awvalid <= 0;
          vif.wvalid  <= 0;
          resp = 2'b11;
          return;
        end
      end
      repeat ($urandom_range(gap_max)) @(posedge vif.clk);
      vif.bready <= 1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > 2000) begin
          error($sformatf("write %04h got no response", address));
          break;
        end
      end while (!(vif.bvalid && vif.bready));
      resp = vif.bresp;
      vif.bready <= 0;
    endtask

    task automatic read(int address, output bit [31:0] data, output bit [1:0] resp);
      int waited = 0;
      repeat ($urandom_range(gap_max)) @(posedge vif.clk);
      vif.arvalid <= 1;
      vif.araddr  <= 16'(address);
      do begin
        @(posedge vif.clk);
        if (++waited > 2000) begin
          error($sformatf("read %04h never accepted", address));
          break;
        end
      end while (!(vif.arvalid && vif.arready));
      vif.arvalid <= 0;
      repeat ($urandom_range(gap_max)) @(posedge vif.clk);
      vif.rready <= 1;
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > 2000) begin
          error($sformatf("read %04h returned nothing", address));
          break;
        end
      end while (!(vif.rvalid && vif.rready));
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 0;
    endtask

    // CHECKED ACCESSES
    // A write goes to the model once the block has answered it.
    task automatic write_check(int address, bit [31:0] data, bit [3:0] strobe = 4'hf);
      bit [1:0] resp;
      bit [1:0] expected;
      write(address, data, strobe, resp);
      expected = model.write(address, data, strobe);
      if (resp !== expected) begin
        error($sformatf(
              "write %04h = %08h strobe %h: response %0d, expected %0d",
              address,
              data,
              strobe,
              resp,
              expected
              ));
      end
    endtask

    task automatic read_check(int address);
      bit [31:0] data;
      bit [1:0] resp;
      bit known;
      bit [31:0] expected;
      read(address, data, resp);
      expected = model.read_expect(address, known);
      if (resp !== 2'b00) error($sformatf("read %04h: response %0d", address, resp));
      if (known && data !== expected) begin
        error($sformatf("read %04h: %08h, expected %08h", address, data, expected));
      end
    endtask

    task automatic commit(int kind, int index);
      write_check(
          BRU_GLOBAL_COMMIT,
          (32'(kind) << BRU_GLOBAL_COMMIT_KIND_LSB) | (32'(index) << BRU_GLOBAL_COMMIT_INDEX_LSB));
    endtask

    // ROW WRITE CHECK
    // Every row write seen must match the model's list, in order, within a few cycles.
    task automatic check_rows(string step);
      repeat (4) @(posedge vif.clk);
      while (model.expected_streams.size() > 0 || seen_streams.size() > 0) begin
        if (model.expected_streams.size() == 0) begin
          error($sformatf("%s: unexpected stream row write %0d", step, seen_streams[0].index));
          void'(seen_streams.pop_front());
        end else if (seen_streams.size() == 0) begin
          error($sformatf("%s: missing stream row write %0d", step, model.expected_streams[0].index
                ));
          void'(model.expected_streams.pop_front());
        end else begin
          stream_row_t seen = seen_streams.pop_front();
          stream_row_t expected = model.expected_streams.pop_front();
          if (seen != expected) begin
            error($sformatf("%s: stream row write %p, expected %p", step, seen, expected));
          end
        end
      end
      // Rows of one destination keep their order, and the order between destinations is free.
      while (seen_dests.size() > 0) begin
        dest_row_t seen = seen_dests.pop_front();
        int found = -1;
        foreach (model.expected_dests[k]) begin
          if (found < 0 && model.expected_dests[k].index == seen.index) found = k;
        end
        if (found < 0) begin
          error($sformatf("%s: unexpected destination row write %0d", step, seen.index));
        end else begin
          dest_row_t expected = model.expected_dests[found];
          model.expected_dests.delete(found);
          if (seen != expected) begin
            error($sformatf(
                  "%s: destination row write %0d port %0d restart %0d parity %0d, expected %0d port %0d restart %0d parity %0d, words %h / %h",
                  step,
                  seen.index,
                  seen.port,
                  seen.restart,
                  seen.parity,
                  expected.index,
                  expected.port,
                  expected.restart,
                  expected.parity,
                  seen.words,
                  expected.words
                  ));
          end
        end
      end
      while (model.expected_dests.size() > 0) begin
        error($sformatf(
              "%s: missing destination row write %0d", step, model.expected_dests[0].index));
        void'(model.expected_dests.pop_front());
      end
    endtask

    // Port levels must equal the active port rows of the model.
    function void check_port_levels(string step);
      for (int port = 0; port < PORTS; port++) begin
        bit [31:0] ctrl = model.port_active[port][0];
        bit [47:0] mac = {model.port_active[port][2][15:0], model.port_active[port][1]};
        if (vif.port_enable[port] !== ctrl[BRU_PORT_CTRL_ENABLE_LSB] ||
            vif.port_rate_25g[port] !== ctrl[BRU_PORT_CTRL_RATE_25G_LSB] ||
            vif.port_retx_share[port*8+:8] !== ctrl[15:8] ||
            vif.port_mac[port*48+:48] !== mac ||
            vif.port_ip[port*32+:32] !== model.port_active[port][3]) begin
          error($sformatf("%s: port %0d levels differ from the committed row", step, port));
        end
      end
    endfunction

    // Global levels must equal the model's registers.
    function void check_global_levels(string step);
      bit [39:0] base = {
        model.value[BRU_GLOBAL_DRAM_BASE_HI][7:0],
        model.value[BRU_GLOBAL_DRAM_BASE_LO][31:14],
        14'h0
      };
      if (vif.global_enable !== model.value[BRU_GLOBAL_CTRL][0] ||
          vif.payload_size !== model.value[BRU_GLOBAL_PAYLOAD_SIZE][13:0] ||
          vif.slot_size_log2 !== model.value[BRU_GLOBAL_SLOT_SIZE][3:0] ||
          vif.dram_base !== base ||
          vif.skid_bytes !== model.value[BRU_GLOBAL_SKID][16:0] ||
          vif.xoff_hysteresis !== model.value[BRU_GLOBAL_XOFF_HYSTERESIS][16:0] ||
          vif.tick_prescale !== model.value[BRU_GLOBAL_TICK_PRESCALE][15:0] ||
          vif.local_udp_port !== model.value[BRU_GLOBAL_LOCAL_UDP_PORT][15:0] ||
          vif.mem_write_weight !== model.value[BRU_GLOBAL_MEM_WEIGHT][15:0] ||
          vif.mem_read_weight !== model.value[BRU_GLOBAL_MEM_WEIGHT][31:16] ||
          vif.junk_rate !== model.value[BRU_GLOBAL_RATE_LIMIT][15:0] ||
          vif.arp_rate !== model.value[BRU_GLOBAL_RATE_LIMIT][31:16] ||
          vif.arp_retry_us !== model.value[BRU_GLOBAL_ARP_TIMING][15:0] ||
          vif.arp_refresh_ms !== model.value[BRU_GLOBAL_ARP_TIMING][31:16] ||
          vif.arp_attempts !== model.value[BRU_GLOBAL_ARP_ATTEMPTS][3:0]) begin
        error($sformatf("%s: global levels differ from the registers", step));
      end
    endfunction

    function void check_irq(string step);
      bit [31:0] mask = model.value[BRU_GLOBAL_INT_MASK];
      bit expected = |(model.int_status & mask[STATUS_W-1:0]);
      if (vif.irq !== expected) begin
        error($sformatf(
              "%s: irq %0b, expected %0b (status %h mask %h)",
              step,
              vif.irq,
              expected,
              model.int_status,
              mask[STATUS_W-1:0]
              ));
      end
    endfunction

    // Reads a counter, low half then high half, and checks that the pair lies
    // between the model count when the low read was accepted and when it returned.
    task automatic counter_check(int address);
      bit [31:0] low;
      bit [31:0] high;
      bit [1:0] resp;
      longint unsigned count_first;
      longint unsigned count_last;
      longint unsigned seen;
      count_first = model.counter(address);
      read(address, low, resp);
      count_last = model.counter(address);
      read(address + 4, high, resp);
      seen = {high, low};
      if (seen < count_first || seen > count_last) begin
        error($sformatf(
              "counter %04h: %0d, expected between %0d and %0d",
              address,
              seen,
              count_first,
              count_last
              ));
      end
    endtask
  endclass

endpackage
