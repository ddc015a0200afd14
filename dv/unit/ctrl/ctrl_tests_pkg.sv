// Directed and random tests of bru_ctrl, run on one environment each.
package ctrl_tests_pkg;
  import bru_regs_pkg::*;
  import ctrl_env_pkg::*;

  class ctrl_tests;
    ctrl_env env;
    bit [31:0] patterns[3];
    int holes[$];

    function new(ctrl_env env);
      this.env = env;
    endfunction

    // HELPERS
    task wait_cycles(int count);
      repeat (count) @(posedge env.vif.clk);
    endtask

    task reset_block(int count);
      env.vif.rst <= 1'b1;
      env.clear_inputs();
      env.model.reset();
      env.model.fill_done = 0;
      foreach (env.model.dest_state[dest]) begin
        env.model.dest_state[dest] = 0;
        env.model.dest_busy[dest] = 0;
        env.model.dest_epoch[dest] = 0;
        env.model.dest_base[dest] = 0;
        env.model.dest_next[dest] = 0;
        env.model.dest_resolved[dest] = 0;
        env.model.dest_nocopy[dest] = 0;
      end
      wait_cycles(count);
      env.vif.rst <= 1'b0;
      wait_cycles(1);
    endtask

    task set_state(int dest, int state);
      env.model.dest_state[dest] = 3'(state);
      env.vif.dest_state[dest*3+:3] <= 3'(state);
      wait_cycles(2);
    endtask

    task set_busy(int dest, bit busy);
      env.model.dest_busy[dest] = busy;
      env.vif.dest_busy[dest] <= busy;
      wait_cycles(2);
      if (!busy) begin
        env.model.apply_move(dest);
        wait_cycles(6);
      end
    endtask

    // Drives the live destination inputs with a pattern the model also holds. Each
    // vector is assigned whole, because Verilator keeps only the last of several
    // nonblocking writes to parts of one interface vector in a time step.
    task drive_live();
      bit [ 255:0] epochs = '0;
      bit [1023:0] bases = '0;
      bit [1023:0] nexts = '0;
      bit [  31:0] resolved = '0;
      bit [  31:0] nocopy = '0;
      env.model.fill_done = 1;
      env.vif.fill_done <= 1;
      for (int dest = 0; dest < env.model.num_dests; dest++) begin
        env.model.dest_epoch[dest] = 8'($urandom);
        env.model.dest_base[dest] = $urandom;
        env.model.dest_next[dest] = $urandom;
        env.model.dest_resolved[dest] = 1'($urandom);
        env.model.dest_nocopy[dest] = 1'($urandom);
        epochs[dest*8+:8] = env.model.dest_epoch[dest];
        bases[dest*32+:32] = env.model.dest_base[dest];
        nexts[dest*32+:32] = env.model.dest_next[dest];
        resolved[dest] = env.model.dest_resolved[dest];
        nocopy[dest] = env.model.dest_nocopy[dest];
      end
      env.vif.dest_epoch <= epochs;
      env.vif.dest_base <= bases;
      env.vif.dest_next <= nexts;
      env.vif.dest_resolved <= resolved;
      env.vif.dest_nocopy <= nocopy;
      wait_cycles(2);
    endtask

    // Drives the staged-words flag of one stream and waits until the block has taken it.
    task set_held(int stream, bit held);
      bit [63:0] flags = '0;
      env.model.set_held(stream, held);
      foreach (env.model.stream_held[index]) flags[index] = env.model.stream_held[index];
      env.vif.stream_held <= flags;
      wait_cycles(3);
    endtask

    function int dest_address(int dest, int word);
      return BRU_DEST_BASE + dest * BRU_DEST_STRIDE + word * 4;
    endfunction

    function int port_address(int port, int word);
      return BRU_PORT_BASE + port * BRU_PORT_STRIDE + word * 4;
    endfunction

    function int stream_address(int stream, int word);
      return BRU_STREAM_BASE + stream * BRU_STREAM_STRIDE + word * 4;
    endfunction

    task write_port(int port, bit enable);
      env.write_check(port_address(port, 0), {16'h0, 8'($urandom), 6'h0, 1'($urandom), enable});
      env.write_check(port_address(port, 1), $urandom);
      env.write_check(port_address(port, 2), $urandom);
      env.write_check(port_address(port, 3), $urandom);
    endtask

    task write_stream(int stream, bit enable, int dest, int quota);
      env.write_check(stream_address(stream, 0), {19'h0, 5'(dest), 7'h0, enable});
      env.write_check(stream_address(stream, 1), 32'(quota));
    endtask

    // A destination row with random addresses and the given checked fields.
    // The session epoch differs from the current one, so enabling never hits EPOCH_REUSED.
    task write_dest(int dest, bit enable, int port, int base, int log2, int limit, int rto_min,
                    int rto_max, int weight);
      bit [7:0] epoch = env.model.dest_epoch[dest] + 8'($urandom_range(255, 1));
      env.write_check(dest_address(dest, 0), {
                      8'h0,
                      epoch,
                      1'b0,
                      3'($urandom),
                      4'($urandom),
                      2'b00,
                      2'(port),
                      2'b00,
                      1'($urandom),
                      enable
                      });
      for (int word = 1; word <= 5; word++) env.write_check(dest_address(dest, word), $urandom);
      env.write_check(dest_address(dest, 6), {16'($urandom_range(65535, 1)), 16'($urandom)});
      env.write_check(dest_address(dest, 7), {12'h0, 4'(log2), 2'b00, 14'(base)});
      env.write_check(dest_address(dest, 8), {1'b0, 15'($urandom), 3'b000, 13'(limit)});
      env.write_check(dest_address(dest, 9), $urandom);
      env.write_check(dest_address(dest, 10), {16'(rto_max), 16'(rto_min)});
      env.write_check(dest_address(dest, 11), {16'($urandom), 8'h0, 8'(weight)});
      env.write_check(dest_address(dest, 12), $urandom);
    endtask

    task read_status();
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.read_check(BRU_GLOBAL_INT_STATUS);
    endtask

    task commit_and_check(int kind, int index, string step);
      env.commit(kind, index);
      read_status();
      env.check_rows(step);
      env.check_port_levels(step);
    endtask

    // RESET VALUES
    task test_reset_values();
      for (int row = 0; row < BRU_REG_COUNT; row++) env.read_check(BRU_REG_ADDRESS[row]);
      env.check_global_levels("reset levels");
      env.check_port_levels("reset levels");
      if (env.vif.irq !== 1'b0) env.error("irq high after reset");
      if (env.vif.port_pending !== '0) env.error("port change pending after reset");
    endtask

    // WRITE AND READ OF EVERY FIELD
    // Ones, zeros and a random word go to every register but COMMIT, each read back.
    task test_walk();
      for (int row = 0; row < BRU_REG_COUNT; row++) begin
        int address = BRU_REG_ADDRESS[row];
        if (address == BRU_GLOBAL_COMMIT) continue;
        patterns[0] = '1;
        patterns[1] = '0;
        patterns[2] = $urandom;
        patterns.shuffle();
        foreach (patterns[index]) begin
          env.write_check(address, patterns[index]);
          env.read_check(address);
        end
        if (address < BRU_PORT_BASE) env.read_check(BRU_GLOBAL_COMMIT_STATUS);
        env.check_irq("walk");
      end
      env.check_global_levels("walk");
      env.check_port_levels("walk");
      env.check_rows("walk");
    endtask

    // PARTIAL STROBES
    task test_strobes(int count);
      for (int step = 0; step < count; step++) begin
        int address = BRU_REG_ADDRESS[$urandom_range(BRU_REG_COUNT-1)];
        env.write_check(address, $urandom, 4'($urandom_range(14)));
        env.read_check(address);
      end
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.check_rows("strobes");
    endtask

    // UNMAPPED ADDRESSES AND IGNORED LOW BITS
    task test_unmapped();
      holes = '{
          'h005c,
          'h004c,
          'h00f8,
          'h00fc,
          'h0110,
          'h013c,
          'h01fc,
          'h0200,
          'h03fc,
          'h0408,
          'h040c,
          'h07fc,
          'h1080,
          'h10fc,
          'h1128,
          'h113c,
          'h1300,
          'h13fc,
          'h1c00,
          'h1ffc,
          'h2000,
          'h8000,
          'hfffc
      };
      for (int step = 0; step < 10; step++)
        holes.push_back($urandom_range('hfffc, 'h2000) & 'hfffc);
      foreach (holes[index]) begin
        env.write_check(holes[index], $urandom);
        env.read_check(holes[index]);
      end
      env.write_check(BRU_GLOBAL_SKID + 3, $urandom);
      env.read_check(BRU_GLOBAL_SKID + 2);
      env.write_check(dest_address(0, 9) + 1, $urandom);
      env.read_check(dest_address(0, 9) + 3);
      for (int row = 0; row < BRU_REG_COUNT; row += 7) env.read_check(BRU_REG_ADDRESS[row]);
      env.check_rows("unmapped");
    endtask

    // PORT COMMITS
    task test_port_commits();
      for (int port = 0; port < 3; port++) begin
        write_port(port, 1);
        commit_and_check(BRU_COMMIT_KIND_PORT, port, "port enable");
      end
      write_port(3, 0);
      commit_and_check(BRU_COMMIT_KIND_PORT, 3, "port disabled");
      commit_and_check(BRU_COMMIT_KIND_PORT, 5, "port index range");
      commit_and_check(BRU_COMMIT_KIND_GLOBAL, 1, "commit of kind zero");
      // An enabled destination on port 1 keeps the port from being disabled.
      write_dest(1, 1, 1, 512, 9, 100, 10, 20, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 1, "destination on port 1");
      write_port(1, 0);
      commit_and_check(BRU_COMMIT_KIND_PORT, 1, "port in use");
      write_dest(1, 0, 1, 512, 9, 100, 10, 20, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 1, "destination disabled");
      commit_and_check(BRU_COMMIT_KIND_PORT, 1, "port now free");
      write_port(1, 1);
      commit_and_check(BRU_COMMIT_KIND_PORT, 1, "port enabled again");
    endtask

    // STREAM COMMITS
    // Four streams of a link fill its staging exactly, so one byte more is refused.
    // The frame rule of test_stream_quota is kept low here so that it does not hide the sum.
    task test_stream_commits();
      int staging = env.model.staging_pages * 256;
      int quota = staging / 4 - 512;
      int dests = env.model.num_dests;
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 64);
      env.write_check(BRU_GLOBAL_SKID, 192);
      env.write_check(BRU_GLOBAL_XOFF_HYSTERESIS, 0);
      for (int stream = 16; stream < 20; stream++) begin
        write_stream(stream, 1, $urandom_range(dests - 1), quota);
        commit_and_check(BRU_COMMIT_KIND_STREAM, stream, "stream fill");
      end
      write_stream(17, 1, 0, quota + 1);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 17, "stream over staging");
      write_stream(20, 1, 0, 0);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 20, "fifth stream");
      write_stream(18, 0, 0, quota);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 18, "stream disabled");
      write_stream(17, 1, 0, quota + 1);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 17, "stream grown");
      write_stream(33, 1, 31, 100);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 33, "stream destination index");
      for (int stream = 0; stream < 16; stream++) begin
        write_stream(stream, 1, $urandom_range(31), $urandom_range(staging / 8));
        commit_and_check(BRU_COMMIT_KIND_STREAM, stream, "stream random quota");
      end
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 1400);
      env.write_check(BRU_GLOBAL_SKID, 512);
      env.write_check(BRU_GLOBAL_XOFF_HYSTERESIS, 1024);
    endtask

    // STAGED STREAMS IN THE STAGING RULE
    // A stream that still holds staged words keeps its charge in the sum after it is disabled,
    // and a lower QUOTA does not lower the charge until the stream is empty. Link 3 starts with
    // every stream disabled and empty.
    task test_stream_held();
      int staging = env.model.staging_pages * 256;
      int full = staging - 512;
      int eighth = staging / 8;
      int half = staging / 2 - 512;
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 64);
      env.write_check(BRU_GLOBAL_SKID, 192);
      env.write_check(BRU_GLOBAL_XOFF_HYSTERESIS, 0);
      // disabled with events staged for a destination that takes none
      write_stream(48, 1, 0, full);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 48, "held: whole staging");
      set_held(48, 1);
      write_stream(48, 0, 0, full);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 48, "held: disabled with words staged");
      write_stream(49, 1, 0, full);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 49, "held: second stream over a disabled one");
      write_stream(49, 0, 0, full);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 49, "held: disabled row beside a disabled one");
      set_held(48, 0);
      write_stream(49, 1, 1, full);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 49, "held: second stream once staging is empty");
      // a lower QUOTA while words are staged, enabled and through a disable
      set_held(49, 1);
      write_stream(49, 1, 1, eighth);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 49, "held: lower quota while enabled");
      write_stream(50, 1, 2, half);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 50, "held: room of a lowered quota");
      write_stream(49, 0, 1, eighth);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 49, "held: disabled after the lower quota");
      write_stream(49, 1, 1, eighth);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 49, "held: enabled again below its words");
      commit_and_check(BRU_COMMIT_KIND_STREAM, 50, "held: room still taken");
      set_held(49, 0);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 50, "held: room once the stream is empty");
      // a move to another destination keeps the charge
      set_held(50, 1);
      write_stream(50, 0, 3, half);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 50, "held: moved and disabled");
      write_stream(51, 1, 0, half);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 51, "held: over a moved stream");
      set_held(50, 0);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 51, "held: after the moved stream is empty");
      // a disabled stream counts 512 bytes for words it took after its empty charge
      write_stream(52, 0, 0, full);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 52, "held: disabled with no words");
      set_held(52, 1);
      write_stream(53, 1, 0, staging - eighth - half - 1536);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 53, "held: last bytes beside a late word");
      set_held(52, 0);
      commit_and_check(BRU_COMMIT_KIND_STREAM, 53, "held: last bytes after the late word");
      for (int stream = 48; stream < 54; stream++) begin
        write_stream(stream, 0, 0, 0);
        commit_and_check(BRU_COMMIT_KIND_STREAM, stream, "held: link off");
      end
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 1400);
      env.write_check(BRU_GLOBAL_SKID, 512);
      env.write_check(BRU_GLOBAL_XOFF_HYSTERESIS, 1024);
    endtask

    // DESTINATION COMMITS
    task test_dest_commits();
      int last = env.model.num_dests - 1;
      int fse = env.model.frame_state_entries;
      write_dest(2, 1, 0, 0, 9, 512, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 2, "destination accepted");
      write_dest(3, 1, 0, 64, 6, 0, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 3, "window limit zero");
      write_dest(3, 1, 0, 64, 6, 65, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 3, "window above region");
      write_dest(3, 1, 0, 0, 5, 1, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 3, "region too small");
      write_dest(3, 1, 0, 0, 13, 1, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 3, "region too large");
      write_dest(3, 1, 0, 96, 6, 1, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 3, "region misaligned");
      write_dest(3, 1, 0, fse, 6, 1, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 3, "region past the frame state");
      write_dest(3, 1, 0, fse - 512, 10, 1, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 3, "region end past the frame state");
      write_dest(3, 1, 0, fse - 1024, 10, 1024, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 3, "region at the end");
      write_dest(4, 1, 0, 128, 6, 64, 0, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 4, "timeout zero");
      write_dest(4, 1, 0, 128, 6, 64, 300, 299, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 4, "timeout inverted");
      write_dest(4, 1, 0, 128, 6, 64, 300, 300, 0);
      commit_and_check(BRU_COMMIT_KIND_DEST, 4, "zero weight");
      write_dest(4, 0, 0, 128, 6, 0, 0, 10000, 0);
      commit_and_check(BRU_COMMIT_KIND_DEST, 4, "lowest reason wins");
      write_dest(4, 1, 3, 128, 6, 64, 300, 300, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 4, "enabled on a disabled port");
      write_dest(4, 0, 3, 128, 6, 64, 300, 300, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 4, "disabled on a disabled port");
      commit_and_check(BRU_COMMIT_KIND_DEST, last + 1, "destination index range");
      commit_and_check(BRU_COMMIT_KIND_DEST, 63, "destination index range");
      // Busy destination: region changes need DISABLED, enabling needs not DRAINING.
      set_state(2, BRU_DEST_STATE_ACTIVE);
      write_dest(2, 1, 0, 512, 9, 512, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 2, "region change while active");
      write_dest(2, 1, 0, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 2, "same region while active");
      set_state(2, BRU_DEST_STATE_DRAINING);
      write_dest(2, 1, 0, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 2, "enable while draining");
      write_dest(2, 0, 0, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 2, "disable while draining");
      set_state(2, BRU_DEST_STATE_DISABLED);
      write_dest(2, 1, 2, 1024, 8, 256, 1, 65535, 255);
      commit_and_check(BRU_COMMIT_KIND_DEST, 2, "region change while disabled");
      write_dest(last, 1, 0, 0, 12, 4096, 1, 1, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, last, "last destination");
    endtask

    // RANDOM COMMITS
    // Rows are partly rewritten with mostly valid fields before every commit.
    function int pick(int valid, int invalid, int percent);
      return ($urandom_range(99) < percent) ? invalid : valid;
    endfunction

    task test_random_commits(int count);
      int dests = env.model.num_dests;
      int fse = env.model.frame_state_entries;
      for (int step = 0; step < count; step++) begin
        int kind = $urandom_range(3, 1);
        if (kind == BRU_COMMIT_KIND_PORT) begin
          int port = pick($urandom_range(3), $urandom_range(63, 4), 10);
          if (port < 4) write_port(port, $urandom_range(99) < 80);
          commit_and_check(kind, port, "random port");
        end else if (kind == BRU_COMMIT_KIND_STREAM) begin
          int stream = $urandom_range(63);
          if ($urandom_range(99) < 20) set_held($urandom_range(63), $urandom_range(1));
          write_stream(stream, $urandom_range(1), $urandom_range(31), $urandom_range(
                       env.model.staging_pages * 64));
          commit_and_check(kind, stream, "random stream");
        end else begin
          int dest = pick($urandom_range(dests - 1), $urandom_range(63, dests), 5);
          int log2 = pick($urandom_range(12, 6), $urandom_range(15), 5);
          int size = 1 << log2;
          int base = pick(size * $urandom_range(fse / size - 1), $urandom_range(fse * 2), 5);
          int limit = pick($urandom_range(size, 1), $urandom_range(8191), 5);
          int rto_min = pick($urandom_range(1000, 1), 0, 5);
          int rto_max = pick($urandom_range(65535, 1000), $urandom_range(rto_min), 5);
          int weight = pick($urandom_range(255, 1), 0, 5);
          int port = $urandom_range(3);
          if (fse / size < 1) base = 0;
          if (dest < dests) begin
            set_state(dest, pick(BRU_DEST_STATE_DISABLED, $urandom_range(5), 20));
            if ($urandom_range(99) < 25) set_busy(dest, !env.model.dest_busy[dest]);
            write_dest(dest, $urandom_range(99) < 70, port, base, log2, limit, rto_min, rto_max,
                       weight);
          end
          commit_and_check(kind, dest, "random destination");
          if (dest < dests && $urandom_range(99) < 50) set_busy(dest, 0);
        end
      end
      for (int dest = 0; dest < dests; dest++) begin
        set_busy(dest, 0);
        set_state(dest, BRU_DEST_STATE_DISABLED);
      end
      env.check_rows("random commits");
    endtask

    // DEFERRED PORT CHANGE
    task test_deferred();
      for (int port = 0; port < 4; port++) begin
        write_port(port, 1);
        commit_and_check(BRU_COMMIT_KIND_PORT, port, "ports on");
      end
      write_dest(5, 1, 1, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 5, "destination on port 1");
      // Port 3 has no enabled destination, so only the pending move holds it.
      set_busy(5, 1);
      write_dest(5, 1, 3, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 5, "port change deferred");
      env.read_check(dest_address(5, 13));
      if (env.vif.port_pending[5] !== 1'b1) env.error("port change not shown as pending");
      write_port(3, 0);
      commit_and_check(BRU_COMMIT_KIND_PORT, 3, "pending target port disabled");
      write_port(1, 0);
      commit_and_check(BRU_COMMIT_KIND_PORT, 1, "old port disabled");
      set_busy(5, 0);
      env.check_rows("deferred change applied");
      env.read_check(dest_address(5, 13));
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      if (env.vif.port_pending[5] !== 1'b0) env.error("port change still pending");
      commit_and_check(BRU_COMMIT_KIND_PORT, 1, "old port disabled after the move");
      // A change back to the old port before the move cancels it.
      write_port(1, 1);
      commit_and_check(BRU_COMMIT_KIND_PORT, 1, "port 1 on");
      set_busy(5, 1);
      write_dest(5, 1, 1, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 5, "second deferral");
      write_dest(5, 1, 3, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 5, "change back");
      set_busy(5, 0);
      env.check_rows("no move after the change back");
      env.read_check(dest_address(5, 13));
      // A port change of a destination with nothing outstanding applies at once.
      write_dest(5, 1, 0, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, 5, "immediate port change");
    endtask

    // FAILOVER SWAP
    // A failover is a pulse that is always taken. The swap waits for the engine and is
    // written to the units as a row write of the destination.
    task pulse_failover(int dest);
      env.vif.failover_valid <= 1;
      env.vif.failover_dest  <= 5'(dest);
      @(posedge env.vif.clk);
      env.vif.failover_valid <= 0;
      env.model.failover(dest);
    endtask

    // The loss monitor's answers to a restart: the take of its replay, or a refused row.
    task pulse_restart_taken(int dest);
      env.vif.restart_taken_valid <= 1;
      env.vif.restart_taken_dest  <= 5'(dest);
      @(posedge env.vif.clk);
      env.vif.restart_taken_valid <= 0;
      env.model.restart_end(dest);
    endtask

    task pulse_restart_refused(int dest);
      env.vif.restart_refused_valid <= 1;
      env.vif.restart_refused_dest  <= 5'(dest);
      @(posedge env.vif.clk);
      env.vif.restart_refused_valid <= 0;
      env.model.restart_end(dest);
    endtask

    task test_failover();
      int dest = 6;
      write_dest(dest, 1, 0, 1024, 9, 100, 200, 10000, 1);
      env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "destination with standby");
      // A shadow edit of the standby that was never committed does not take part.
      env.write_check(dest_address(dest, 4), $urandom);
      pulse_failover(dest);
      wait_cycles(8);
      env.check_rows("failover swap");
      for (int word = 0; word < 13; word++) env.read_check(dest_address(dest, word));
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "commit after failover");
      // A failover pulse in the cycle of a commit request.
      env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
      env.write_check(dest_address(dest, 5), $urandom);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "standby again");
      fork
        env.commit(BRU_COMMIT_KIND_DEST, 7);
        pulse_failover(dest);
      join
      wait_cycles(10);
      read_status();
      env.check_rows("commit beside a failover");
      for (int word = 0; word < 13; word++) env.read_check(dest_address(dest, word));
      // A failover while a port move waits: the move writes the swapped active row.
      for (int word = 4; word <= 6; word++) env.write_check(dest_address(dest, word), $urandom);
      env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "standby before the move");
      set_busy(dest, 1);
      env.write_check(dest_address(dest, 0), (env.model.shadow_dest(dest, 0
                      ) & ~BRU_DEST_CTRL_PORT_MASK) | 32'h10);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "move waits");
      pulse_failover(dest);
      wait_cycles(8);
      set_busy(dest, 0);
      env.check_rows("move after a failover");
      for (int word = 0; word < 4; word++) env.read_check(dest_address(dest, word));
    endtask

    // RESTART AND PARITY
    // A session start writes the parity of the row's epoch. A failover turns it, and a commit
    // with ENABLE on a HALTED destination is a restart under the next parity, with no epoch
    // check, counted once until the loss monitor reports the restart taken. A failover pulse while
    // the restart is outstanding writes the restart row again under the next parity, without
    // a swap. Clearing ENABLE ends the restart, and a later pulse is dropped.
    task test_restart();
      int dest = 4;
      bit [31:0] ctrl;
      write_dest(dest, 1, 0, 2048, 9, 100, 200, 10000, 1);
      env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart: session start");
      set_state(dest, BRU_DEST_STATE_ACTIVE);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart: commit while active");
      pulse_failover(dest);
      wait_cycles(8);
      env.check_rows("restart: failover");
      set_state(dest, BRU_DEST_STATE_HALTED);
      // the row's epoch equals the current one, which a restart does not check
      ctrl = (env.model.shadow_dest(dest, 0) & ~BRU_DEST_CTRL_EPOCH_MASK) |
          (32'(env.model.dest_epoch[dest]) << BRU_DEST_CTRL_EPOCH_LSB);
      env.write_check(dest_address(dest, 0), ctrl);
      env.write_check(dest_address(dest, 1), $urandom);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart: restart commit");
      if (env.model.status_refused) env.error("restart: restart commit refused");
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart: second restart commit");
      pulse_failover(dest);
      wait_cycles(8);
      env.check_rows("restart: failover while the restart is outstanding");
      for (int word = 0; word < 7; word++) env.read_check(dest_address(dest, word));
      pulse_restart_taken(dest);
      set_state(dest, BRU_DEST_STATE_DEAD);
      set_state(dest, BRU_DEST_STATE_ACTIVE);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart: commit after the restart");
      set_state(dest, BRU_DEST_STATE_HALTED);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart: second restart");
      env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) & ~32'h1);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart: disable");
      set_state(dest, BRU_DEST_STATE_DISABLED);
      pulse_failover(dest);
      wait_cycles(8);
      env.check_rows("restart: pulse after the session ended");
      for (int word = 0; word < 4; word++) env.read_check(dest_address(dest, word));
    endtask

    // RESTART END
    // The restart ends on the loss monitor's answer, whatever state the destination shows.
    // The take is reported while the destination still reads HALTED (a mark that halted again
    // before any other state was seen), so the next commit is a new restart under the next
    // parity. A refused restart row ends the restart too, and a failover pulse after it swaps
    // the standby in rather than writing the restart again.
    task test_restart_end();
      int dest = 10;
      write_dest(dest, 1, 0, 4096, 9, 100, 200, 10000, 256);
      env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart end: session start");
      set_state(dest, BRU_DEST_STATE_HALTED);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart end: restart commit");
      pulse_restart_taken(dest);
      wait_cycles(2);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart end: restart after a take seen HALTED");
      // a take in the cycle of the commit request
      fork
        env.commit(BRU_COMMIT_KIND_DEST, dest);
        pulse_restart_taken(dest);
      join
      wait_cycles(10);
      read_status();
      env.check_rows("restart end: take beside a commit");
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "restart end: restart after that take");
      pulse_restart_refused(dest);
      wait_cycles(2);
      pulse_failover(dest);
      wait_cycles(8);
      env.check_rows("restart end: failover after a refused restart");
      for (int word = 0; word < 7; word++) env.read_check(dest_address(dest, word));
    endtask

    // A failover pulse while a commit of the destination is under way: the commit's row
    // carries the swapped address (the standby of the active row, not a new one in the
    // commit) and the next parity, the shadow reads back the swap, and no second row follows.
    // The step is read as it was before the clock edge, so the pulse driven after a read
    // cycle lands in the next read cycle, and the one driven after the check cycle lands in
    // the apply cycle.
    task test_swap_in_commit();
      int dest = 7;
      int steps[2] = '{9, 11};
      write_dest(dest, 1, 1, 3072, 9, 100, 200, 10000, 1);
      set_state(dest, BRU_DEST_STATE_DISABLED);
      env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "swap in commit: session");
      set_state(dest, BRU_DEST_STATE_ACTIVE);
      foreach (steps[k]) begin
        for (int word = 4; word <= 5; word++) env.write_check(dest_address(dest, word), $urandom);
        env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
        fork
          env.commit(BRU_COMMIT_KIND_DEST, dest);
          begin
            while (env.vif.commit_step != 5'(steps[k])) @(posedge env.vif.clk);
            env.vif.failover_valid <= 1;
            env.vif.failover_dest  <= 5'(dest);
            @(posedge env.vif.clk);
            env.vif.failover_valid <= 0;
            env.model.failover(dest, 0);
          end
        join
        wait_cycles(10);
        read_status();
        env.check_rows($sformatf("swap in commit at step %0d", steps[k]));
        for (int word = 0; word < 7; word++) env.read_check(dest_address(dest, word));
        env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
        commit_and_check(BRU_COMMIT_KIND_DEST, dest, "swap in commit: standby again");
      end
    endtask

    // A failover pulse in the cycle the commit write is accepted: the swap goes first and
    // the commit, which waits, writes the row after it with the swapped shadow.
    task test_swap_priority();
      int dest = 9 % env.model.num_dests;
      bit done = 0;
      write_dest(dest, 1, 2, 0, 9, 100, 200, 10000, 1);
      set_state(dest, BRU_DEST_STATE_DISABLED);
      env.write_check(BRU_PORT_BASE + 2 * BRU_PORT_STRIDE, 32'h1);
      env.commit(BRU_COMMIT_KIND_PORT, 2);
      env.write_check(dest_address(dest, 0), env.model.shadow_dest(dest, 0) | 32'h2);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "swap priority: session");
      set_state(dest, BRU_DEST_STATE_ACTIVE);
      env.write_check(dest_address(dest, 9), $urandom);
      env.vif.awvalid <= 1;
      env.vif.awaddr <= 16'(BRU_GLOBAL_COMMIT);
      env.vif.wvalid <= 1;
      env.vif.wdata <= (32'(BRU_COMMIT_KIND_DEST) << BRU_GLOBAL_COMMIT_KIND_LSB) |
          (32'(dest) << BRU_GLOBAL_COMMIT_INDEX_LSB);
      env.vif.wstrb <= 4'hf;
      env.vif.failover_valid <= 1;
      env.vif.failover_dest <= 5'(dest);
      @(posedge env.vif.clk);
      env.vif.failover_valid <= 0;
      env.model.failover(dest);
      if (!(env.vif.awready && env.vif.wready)) env.error("swap priority: commit not accepted");
      env.vif.awvalid <= 0;
      env.vif.wvalid  <= 0;
      env.vif.bready  <= 1;
      for (int w = 0; w < 200 && !done; w++) begin
        @(posedge env.vif.clk);
        done = env.vif.bvalid;
      end
      env.vif.bready <= 0;
      void'(env.model.write(BRU_GLOBAL_COMMIT, (32'(BRU_COMMIT_KIND_DEST) <<
                                                BRU_GLOBAL_COMMIT_KIND_LSB) |
                            (32'(dest) << BRU_GLOBAL_COMMIT_INDEX_LSB), 4'hf));
      read_status();
      env.check_rows("swap priority");
      for (int word = 0; word < 4; word++) env.read_check(dest_address(dest, word));
    endtask

    // Failover pulses of several destinations in consecutive cycles all wait and are
    // swapped one after another, in round-robin order from the lowest index.
    task test_failover_burst();
      int dests[$] = '{12, 3, 9, 20};
      foreach (dests[k]) begin
        if (dests[k] >= env.model.num_dests) continue;
        write_dest(dests[k], 1, 0, 512 * k, 9, 100, 200, 10000, 1);
        env.write_check(dest_address(dests[k], 0), env.model.shadow_dest(dests[k], 0) | 32'h2);
        commit_and_check(BRU_COMMIT_KIND_DEST, dests[k], "standby for the burst");
      end
      dests.sort();
      foreach (dests[k]) begin
        if (dests[k] >= env.model.num_dests) continue;
        env.vif.failover_valid <= 1;
        env.vif.failover_dest  <= 5'(dests[k]);
        @(posedge env.vif.clk);
        env.model.failover(dests[k]);
      end
      env.vif.failover_valid <= 0;
      wait_cycles(30);
      env.check_rows("failover burst");
      foreach (dests[k]) begin
        if (dests[k] >= env.model.num_dests) continue;
        for (int word = 0; word < 7; word++) env.read_check(dest_address(dests[k], word));
      end
    endtask

    // SESSION EPOCH
    // Enabling a DISABLED destination with its current epoch is refused. The same epoch
    // is accepted for a destination that is not DISABLED, where it is not used.
    task test_epoch();
      int dest = 11 % env.model.num_dests;
      bit [31:0] ctrl;
      write_dest(dest, 0, 0, 0, 9, 100, 200, 10000, 1);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "epoch row disabled");
      for (int round = 0; round < 4; round++) begin
        bit [7:0] current = 8'($urandom);
        env.model.dest_epoch[dest] = current;
        env.vif.dest_epoch[dest*8+:8] <= current;
        wait_cycles(2);
        ctrl = (env.model.shadow_dest(dest, 0) & ~BRU_DEST_CTRL_EPOCH_MASK) |
            (32'(current) << BRU_DEST_CTRL_EPOCH_LSB) | 32'h1;
        env.write_check(dest_address(dest, 0), ctrl);
        commit_and_check(BRU_COMMIT_KIND_DEST, dest, "session with the current epoch");
        set_state(dest, BRU_DEST_STATE_ACTIVE);
        commit_and_check(BRU_COMMIT_KIND_DEST, dest, "current epoch while active");
        set_state(dest, BRU_DEST_STATE_DISABLED);
        env.write_check(dest_address(dest, 0), ctrl ^ (32'(8'($urandom_range(255, 1
                        ))) << BRU_DEST_CTRL_EPOCH_LSB));
        commit_and_check(BRU_COMMIT_KIND_DEST, dest, "session with a new epoch");
        env.write_check(dest_address(dest, 0), ctrl & ~32'h1);
        commit_and_check(BRU_COMMIT_KIND_DEST, dest, "disable with the current epoch");
      end
      // A zero retransmit rate is refused like a zero weight.
      env.write_check(dest_address(dest, 6), env.model.shadow_dest(dest, 6
                      ) & ~BRU_DEST_STANDBY_MAC_HI_RETX_RATE_MASK);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "zero retransmit rate");
      env.write_check(dest_address(dest, 6), env.model.shadow_dest(dest, 6) | 32'h0001_0000);
      commit_and_check(BRU_COMMIT_KIND_DEST, dest, "retransmit rate one");
      env.model.dest_epoch[dest] = 0;
      env.vif.dest_epoch[dest*8+:8] <= 8'h0;
      wait_cycles(2);
    endtask

    // STREAM QUOTA FOR ONE FRAME
    // An enabled stream needs PAYLOAD_SIZE + 16 + SKID + XOFF_HYSTERESIS bytes of quota,
    // checked at the commit with the global values of the time.
    task test_stream_quota();
      int stream = 45;
      int need;
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 1400);
      env.write_check(BRU_GLOBAL_SKID, 512);
      env.write_check(BRU_GLOBAL_XOFF_HYSTERESIS, 1024);
      need = env.model.stream_need();
      write_stream(stream, 1, 0, need - 1);
      commit_and_check(BRU_COMMIT_KIND_STREAM, stream, "quota one byte short");
      write_stream(stream, 1, 0, need);
      commit_and_check(BRU_COMMIT_KIND_STREAM, stream, "quota exactly one frame");
      write_stream(stream, 0, 0, 0);
      commit_and_check(BRU_COMMIT_KIND_STREAM, stream, "disabled stream with no quota");
      for (int round = 0; round < 6; round++) begin
        env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, $urandom_range(2016, 64));
        env.write_check(BRU_GLOBAL_SKID, $urandom_range(4096));
        env.write_check(BRU_GLOBAL_XOFF_HYSTERESIS, $urandom_range(4096));
        need = env.model.stream_need();
        write_stream(stream, 1, 0, need + $urandom_range(2) - 1);
        commit_and_check(BRU_COMMIT_KIND_STREAM, stream, "quota near one frame");
      end
      write_stream(stream, 0, 0, 0);
      commit_and_check(BRU_COMMIT_KIND_STREAM, stream, "stream off");
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 1400);
      env.write_check(BRU_GLOBAL_SKID, 512);
      env.write_check(BRU_GLOBAL_XOFF_HYSTERESIS, 1024);
    endtask

    // LIVE STATUS
    task test_live();
      drive_live();
      for (int dest = 0; dest < 32; dest++) begin
        set_state(dest % env.model.num_dests, $urandom_range(5));
        for (int word = 13; word < 16; word++) env.read_check(dest_address(dest, word));
      end
      env.read_check(BRU_GLOBAL_STATUS);
      for (int dest = 0; dest < env.model.num_dests; dest++) set_state(dest, 0);
    endtask

    // COUNTERS
    task read_all_counters();
      for (int counter = 0; counter < 16; counter++) begin
        env.counter_check(BRU_STAT_GLOBAL_BASE + counter * 8);
      end
      for (int link = 0; link < 4; link++) begin
        for (int counter = 0; counter < 5; counter++)
        env.counter_check(env.link_counter(link, counter));
      end
      for (int port = 0; port < 4; port++) begin
        for (int counter = 0; counter < 8; counter++)
        env.counter_check(env.port_counter(port, counter));
      end
      for (int dest = 0; dest < env.model.num_dests; dest++) begin
        for (int counter = 0; counter < 8; counter++)
        env.counter_check(env.dest_counter(dest, counter));
      end
      env.read_check(env.dest_counter(env.model.num_dests, 0));
    endtask

    function int random_counter();
      case ($urandom_range(
          3
      ))
        0: return BRU_STAT_GLOBAL_BASE + $urandom_range(15) * 8;
        1: return env.link_counter($urandom_range(3), $urandom_range(4));
        2: return env.port_counter($urandom_range(3), $urandom_range(7));
        default: return env.dest_counter($urandom_range(3), $urandom_range(7));
      endcase
    endfunction

    task test_counters(int rounds);
      env.gap_max = 2;
      for (int round = 0; round < rounds; round++) begin
        env.traffic_percent = (round % 3 == 2) ? 100 : $urandom_range(60, 5);
        env.traffic_on = 1;
        for (int step = 0; step < 40; step++) begin
          env.counter_check(random_counter());
          if ($urandom_range(3) == 0) env.read_check(BRU_GLOBAL_ID);
        end
        env.traffic_on = 0;
        wait_cycles(8);
        read_all_counters();
      end
      env.traffic_percent = 30;
      env.gap_max = 3;
    endtask

    // INTERRUPTS
    // Event sources in the order of the interrupt test, with their INT_STATUS bit.
    localparam int SOURCES = 14;

    function int source_bit(int source);
      case (source)
        6: return BRU_GLOBAL_INT_STATUS_TRUNCATED_LSB;
        7: return BRU_GLOBAL_INT_STATUS_DISABLED_BEAT_LSB;
        8: return BRU_GLOBAL_INT_STATUS_FAILOVER_LSB;
        9: return BRU_GLOBAL_INT_STATUS_HALTED_LSB;
        12: return BRU_GLOBAL_INT_STATUS_BACKOFF_LSB;
        13: return BRU_GLOBAL_INT_STATUS_ARP_RESOLVED_LSB;
        default: return BRU_GLOBAL_INT_STATUS_ERROR_LSB;
      endcase
    endfunction

    task pulse(int source);
      case (source)
        0: env.vif.link_framing_error <= 4'b0100;
        1: env.vif.link_quota_overrun <= 4'b0001;
        2: env.vif.link_staging_full <= 4'b1000;
        3: env.vif.write_fail <= 1;
        4: env.vif.read_fail <= 1;
        5: env.vif.unexpected <= 1;
        6: env.vif.link_truncated <= 4'b0010;
        7: env.vif.link_disabled_beat <= 4'b0001;
        8: env.vif.failover_event <= 1;
        9: env.vif.halted_event <= 1;
        10: begin
          env.vif.arp_fail <= 1;
          env.vif.arp_fail_index <= 5'($urandom_range(env.model.num_dests - 1));
        end
        11: env.vif.late_expiry <= 1;
        12: begin
          env.vif.dest_backoff <= 1;
          env.vif.dest_backoff_index <= 5'($urandom_range(env.model.num_dests - 1));
        end
        default: env.vif.arp_reply <= 1;
      endcase
      @(posedge env.vif.clk);
      env.quiet_events();
      wait_cycles(3);
    endtask

    task test_interrupts();
      bit [31:0] nocopy;
      env.write_check(BRU_GLOBAL_INT_STATUS, '1);
      env.write_check(BRU_GLOBAL_ERR_STATUS, '1);
      env.write_check(BRU_GLOBAL_INT_MASK, 0);
      for (int source = 0; source < SOURCES; source++) begin
        pulse(source);
        env.read_check(BRU_GLOBAL_INT_STATUS);
        env.read_check(BRU_GLOBAL_ERR_STATUS);
        env.check_irq("masked event");
        env.write_check(BRU_GLOBAL_INT_MASK, 32'(1) << source_bit(source));
        wait_cycles(2);
        env.check_irq("unmasked event");
        env.write_check(BRU_GLOBAL_INT_STATUS, 32'(1) << source_bit(source));
        env.write_check(BRU_GLOBAL_ERR_STATUS, '1);
        wait_cycles(2);
        env.check_irq("cleared event");
        env.read_check(BRU_GLOBAL_INT_STATUS);
        env.read_check(BRU_GLOBAL_ERR_STATUS);
        env.write_check(BRU_GLOBAL_INT_MASK, 0);
      end
      // A destination that the tracker halts by itself raises HALTED once, and its bit
      // staying high raises nothing more.
      nocopy = env.vif.dest_nocopy;
      env.vif.dest_nocopy <= '0;
      wait_cycles(2);
      env.write_check(BRU_GLOBAL_INT_STATUS, '1);
      env.vif.dest_nocopy <= 32'(1) << (env.model.num_dests - 1);
      wait_cycles(4);
      env.read_check(BRU_GLOBAL_INT_STATUS);
      if (!env.model.int_status[BRU_GLOBAL_INT_STATUS_HALTED_LSB])
        env.error("tracker halt: HALTED not expected by the model");
      env.write_check(BRU_GLOBAL_INT_STATUS, '1);
      wait_cycles(4);
      env.read_check(BRU_GLOBAL_INT_STATUS);
      env.vif.dest_nocopy <= nocopy;
      wait_cycles(2);
      env.write_check(BRU_GLOBAL_INT_STATUS, '1);
      // A refused commit raises REFUSED.
      env.write_check(BRU_GLOBAL_INT_MASK, '1);
      commit_and_check(BRU_COMMIT_KIND_PORT, 9, "refusal interrupt");
      wait_cycles(2);
      env.check_irq("refusal interrupt");
      env.write_check(BRU_GLOBAL_INT_STATUS, '1);
      wait_cycles(2);
      env.check_irq("refusal cleared");
      // An event in the cycle that its bit is cleared leaves the bit set.
      env.vif.awvalid <= 1;
      env.vif.wvalid <= 1;
      env.vif.awaddr <= 16'(BRU_GLOBAL_INT_STATUS);
      env.vif.wdata <= 32'hff;
      env.vif.wstrb <= 4'hf;
      env.vif.link_disabled_beat <= 4'b0010;
      env.vif.failover_event <= 1;
      @(posedge env.vif.clk);
      if (!env.vif.awready) env.error("clear write not taken with its event");
      env.vif.awvalid <= 0;
      env.vif.wvalid  <= 0;
      env.quiet_events();
      env.vif.bready <= 1;
      @(posedge env.vif.clk);
      while (!env.vif.bvalid) @(posedge env.vif.clk);
      env.vif.bready <= 0;
      env.model.int_status = 8'b0001_1000;
      wait_cycles(3);
      env.read_check(BRU_GLOBAL_INT_STATUS);
      env.check_irq("set and clear in one cycle");
      env.write_check(BRU_GLOBAL_INT_STATUS, '1);
      env.write_check(BRU_GLOBAL_INT_MASK, 0);
    endtask

    // READ AND WRITE OF ONE REGISTER IN ONE CYCLE
    task same_cycle(int address);
      bit [31:0] expected;
      bit [31:0] data = $urandom;
      bit known;
      expected = env.model.read_expect(address, known);
      env.vif.awvalid <= 1;
      env.vif.wvalid  <= 1;
      env.vif.arvalid <= 1;
      env.vif.awaddr  <= 16'(address);
      env.vif.araddr  <= 16'(address);
      env.vif.wdata   <= data;
      env.vif.wstrb   <= 4'hf;
      @(posedge env.vif.clk);
      if (!(env.vif.awready && env.vif.arready)) begin
        env.error($sformatf("read and write of %04h not taken in one cycle", address));
      end
      env.vif.awvalid <= 0;
      env.vif.wvalid  <= 0;
      env.vif.arvalid <= 0;
      env.vif.bready  <= 1;
      env.vif.rready  <= 1;
      fork
        begin
          @(posedge env.vif.clk);
          while (!env.vif.bvalid) @(posedge env.vif.clk);
          env.vif.bready <= 0;
        end
        begin
          @(posedge env.vif.clk);
          while (!env.vif.rvalid) @(posedge env.vif.clk);
          if (env.vif.rdata !== expected) begin
            env.error($sformatf(
                      "read beside a write of %04h gave %08h, expected the old %08h",
                      address,
                      env.vif.rdata,
                      expected
                      ));
          end
          env.vif.rready <= 0;
        end
      join
      void'(env.model.write(address, data, 4'hf));
      env.read_check(address);
    endtask

    task test_same_cycle();
      same_cycle(BRU_GLOBAL_SKID);
      same_cycle(BRU_GLOBAL_INT_MASK);
      same_cycle(port_address(2, 1));
      same_cycle(stream_address(40, 1));
      same_cycle(dest_address(3, 9));
      same_cycle(dest_address(3, 12));
      env.write_check(BRU_GLOBAL_INT_MASK, 0);
    endtask

    // MICROSECOND TIME
    // TIME_US is the number of whole ticks of TICK_PRESCALE + 1 cycles since reset.
    task test_time();
      int period = env.model.clk_mhz;
      int since_reset = 0;
      int last_tick = -1;
      int new_period = 7;
      reset_block(3);
      // reset_block returns at the edge that ends the first cycle out of reset.
      for (int step = 0; step < 3 * period + 5; step++) begin
        if (env.vif.time_us !== 32'(since_reset / period)) begin
          env.error($sformatf(
                    "time %0d at cycle %0d after reset, expected %0d",
                    env.vif.time_us,
                    since_reset,
                    since_reset / period
                    ));
          break;
        end
        if (env.vif.tick !== (since_reset % period == 0 && since_reset > 0)) begin
          env.error($sformatf("tick %0b at cycle %0d after reset", env.vif.tick, since_reset));
          break;
        end
        @(posedge env.vif.clk);
        since_reset++;
      end
      env.write_check(BRU_GLOBAL_TICK_PRESCALE, new_period - 1);
      // Every interval that starts after the write ends uses the new prescale.
      for (int step = 0; step < 2 * period + 6 * new_period; step++) begin
        @(posedge env.vif.clk);
        if (env.vif.tick) begin
          if (last_tick >= 0 && step - last_tick != new_period) begin
            env.error($sformatf(
                      "tick interval %0d after a prescale of %0d", step - last_tick, new_period - 1
                      ));
          end
          last_tick = step;
        end
      end
      env.read_check(BRU_GLOBAL_TICK_PRESCALE);
      begin
        bit [31:0] data;
        bit [1:0] resp;
        int time_first = env.vif.time_us;
        env.read(BRU_GLOBAL_TIME_US, data, resp);
        if (data < time_first || data > env.vif.time_us) begin
          env.error($sformatf(
                    "TIME_US read %0d outside %0d to %0d", data, time_first, env.vif.time_us));
        end
      end
    endtask

    // RESET UNDER TRAFFIC AND ACCESS IN THE FIRST CYCLE AFTER RESET
    task test_reset_traffic();
      bit taken_write = 0;
      bit taken_read = 0;
      bit got_response = 0;
      bit got_data = 0;
      write_port(0, 1);
      commit_and_check(BRU_COMMIT_KIND_PORT, 0, "port for the reset test");
      write_dest(8, 1, 0, 0, 9, 100, 200, 10000, 1);
      env.traffic_percent = 40;
      env.traffic_on = 1;
      wait_cycles(300);
      // A commit is cut by reset while the engine reads its row.
      env.vif.awvalid <= 1;
      env.vif.wvalid  <= 1;
      env.vif.awaddr  <= 16'(BRU_GLOBAL_COMMIT);
      env.vif.wdata   <= {22'h0, 2'(BRU_COMMIT_KIND_DEST), 8'd8};
      env.vif.wstrb   <= 4'hf;
      @(posedge env.vif.clk);
      while (!env.vif.awready) @(posedge env.vif.clk);
      env.vif.awvalid <= 0;
      env.vif.wvalid  <= 0;
      wait_cycles(2);
      env.vif.rst <= 1;
      wait_cycles(1);
      env.model.reset();
      // Requests wait across reset and must be taken in its first cycle after.
      env.vif.awvalid <= 1;
      env.vif.wvalid  <= 1;
      env.vif.awaddr  <= 16'(BRU_GLOBAL_SKID);
      env.vif.wdata   <= 32'h1234;
      env.vif.arvalid <= 1;
      env.vif.araddr  <= 16'(BRU_GLOBAL_ID);
      env.vif.bready  <= 1;
      env.vif.rready  <= 1;
      for (int step = 0; step < 4; step++) begin
        @(posedge env.vif.clk);
        if (env.vif.awready || env.vif.arready || env.vif.bvalid || env.vif.rvalid ||
            env.vif.irq) begin
          env.error("handshake output high in reset");
        end
      end
      env.vif.rst <= 0;
      @(posedge env.vif.clk);
      taken_write = env.vif.awready && env.vif.wready;
      taken_read  = env.vif.arready;
      if (!taken_write || !taken_read) env.error("access in the first cycle after reset not taken");
      env.vif.awvalid <= 0;
      env.vif.wvalid  <= 0;
      env.vif.arvalid <= 0;
      for (int step = 0; step < 40 && !(got_response && got_data); step++) begin
        @(posedge env.vif.clk);
        if (env.vif.bvalid && env.vif.bready) begin
          got_response = 1;
          env.vif.bready <= 0;
        end
        if (env.vif.rvalid && env.vif.rready) begin
          got_data = 1;
          env.vif.rready <= 0;
          if (env.vif.rdata !== BRU_GLOBAL_ID_RESET)
            env.error("first read after reset gave wrong data");
        end
      end
      if (!(got_response && got_data)) env.error("no response to the first accesses after reset");
      void'(env.model.write(BRU_GLOBAL_SKID, 32'h1234, 4'hf));
      wait_cycles(200);
      env.traffic_on = 0;
      wait_cycles(8);
      env.check_rows("reset under traffic");
      read_all_counters();
      for (int row = 0; row < BRU_REG_COUNT; row += 3) env.read_check(BRU_REG_ADDRESS[row]);
      env.read_check(BRU_GLOBAL_INT_STATUS);
      env.read_check(BRU_GLOBAL_ERR_STATUS);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.check_port_levels("after reset");
      env.check_global_levels("after reset");
    endtask

    // CHECKED GLOBAL REGISTERS
    task test_global_checks();
      env.write_check(BRU_GLOBAL_CTRL, 0);
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 63);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 8941);
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 2017);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 2016);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.write_check(BRU_GLOBAL_SLOT_SIZE, 14);
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 8940);
      env.write_check(BRU_GLOBAL_SLOT_SIZE, 13);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.write_check(BRU_GLOBAL_SLOT_SIZE, 15);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.write_check(BRU_GLOBAL_PAYLOAD_SIZE, 1400);
      env.write_check(BRU_GLOBAL_SLOT_SIZE, 10);
      env.write_check(BRU_GLOBAL_SLOT_SIZE, 3);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.write_check(BRU_GLOBAL_MEM_WEIGHT, 32'h0001_0000);
      env.write_check(BRU_GLOBAL_MEM_WEIGHT, 32'h0000_0001);
      env.write_check(BRU_GLOBAL_MEM_WEIGHT, 32'h0001_0001);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.write_check(BRU_GLOBAL_CTRL, 1);
      env.write_check(BRU_GLOBAL_SLOT_SIZE, 12);
      env.write_check(BRU_GLOBAL_DRAM_BASE_LO, 32'hffff_c000);
      env.write_check(BRU_GLOBAL_DRAM_BASE_HI, 32'h0000_00a5);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.write_check(BRU_GLOBAL_CTRL, 0);
      set_state(env.model.num_dests - 1, BRU_DEST_STATE_DRAINING);
      env.write_check(BRU_GLOBAL_DRAM_BASE_HI, 32'h0000_005a);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      set_state(env.model.num_dests - 1, BRU_DEST_STATE_DISABLED);
      env.write_check(BRU_GLOBAL_DRAM_BASE_HI, 32'h0000_005a);
      env.write_check(BRU_GLOBAL_DRAM_BASE_LO, 32'h1234_5678);
      env.write_check(BRU_GLOBAL_SLOT_SIZE, 12);
      env.read_check(BRU_GLOBAL_COMMIT_STATUS);
      env.read_check(BRU_GLOBAL_INT_STATUS);
      env.check_global_levels("checked writes");
      env.write_check(BRU_GLOBAL_INT_STATUS, '1);
    endtask

    // ACCESSES BESIDE A COMMIT
    // Reads of the row being committed, of other rows and of counters go on while
    // the engine walks the row, and must return the shadow and counts as usual.
    task test_concurrent();
      write_dest(9, 1, 0, 2048, 9, 100, 200, 10000, 1);
      write_stream(50, 1, 1, 100);
      for (int round = 0; round < 6; round++) begin
        fork
          env.commit(BRU_COMMIT_KIND_DEST, 9);
          begin
            wait_cycles(round);
            for (int word = 0; word < 13; word += 3) env.read_check(dest_address(9, word));
          end
        join
        fork
          env.commit(BRU_COMMIT_KIND_STREAM, 50);
          begin
            wait_cycles(round);
            env.read_check(stream_address(50, 0));
            env.read_check(stream_address(50, 1));
            env.counter_check(env.dest_counter(1, 0));
          end
        join
        read_status();
        env.check_rows("commit beside reads");
      end
    endtask

    // LATENCY
    // One stream and one destination commit, for the latency report of the testbench.
    task measure_latency();
      write_stream(60, 0, 0, 100);
      env.commit(BRU_COMMIT_KIND_STREAM, 60);
      write_dest(10, 0, 0, 0, 9, 100, 200, 10000, 1);
      env.commit(BRU_COMMIT_KIND_DEST, 10);
      env.check_rows("latency");
    endtask
  endclass

endpackage
