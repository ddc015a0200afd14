// Per-stream queues of closed events, with each stream's head event held in flops.
module bru_ingress_queue #(
    parameter PAGES = 272  // staging pages and one spare page per stream
) (
    clk,
    rst,
    close_valid,
    close_stream,
    close_length,
    close_dest,
    close_payload_size,
    close_trunc,
    close_error,
    refuse_valid,
    refuse_stream,
    refuse_dest,
    pop_valid,
    pop_stream,
    closed_count,
    queue_room,
    refused_waiting,
    refused_taken,
    head_valid,
    head_load,
    head_length,
    head_dest,
    head_payload_size,
    head_trunc,
    head_error
);

  // The shared table is included whole and only part of it is used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bru_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STREAMS = 16;
  localparam STREAM_W = 4;
  localparam PAGE_W = $clog2(PAGES);
  localparam LEN_W = PAGE_W + 9;
  localparam DESC_DEPTH = 64;  // queued events per stream behind the head
  localparam DESC_INDEX_W = 6;
  localparam DESC_COUNT_W = 7;
  localparam DESC_W = LEN_W + BRU_DEST_W + BRU_LEN_W + 2;
  localparam RAM_DEPTH = STREAMS * DESC_DEPTH;

  localparam [DESC_COUNT_W-1:0] COUNT_ONE = 1;
  localparam [DESC_COUNT_W-1:0] COUNT_ROOM = DESC_DEPTH;
  localparam [DESC_INDEX_W-1:0] INDEX_ONE = 1;
  localparam SEGMENTS = 4;  // runs of one kind among the events behind the head
  localparam SEGMENT_W = 3;
  localparam [SEGMENT_W-1:0] SEGMENT_ONE = 1;
  localparam [SEGMENT_W-1:0] SEGMENT_SPARE = SEGMENTS - 2;
  localparam RUNS = 2;  // destinations among the refused events of a stream
  localparam RUN_W = 2;
  localparam [RUN_W-1:0] RUN_ONE = 1;
  localparam [RUN_W-1:0] RUN_FULL = RUNS;
  // Refused events wrap like the event numbers they stand for.
  localparam REFUSED_W = BRU_EVENT_W;
  localparam [REFUSED_W-1:0] REFUSED_ONE = 1;
  localparam [REFUSED_W-1:0] REFUSED_ZERO = 0;
  localparam [BRU_LEN_W-1:0] EMPTY_SIZE = BRU_MIN_PAYLOAD;
  localparam [LEN_W-1:0] EMPTY_LENGTH = 0;

  input wire clk;
  input wire rst;
  input wire close_valid;
  input wire [STREAM_W-1:0] close_stream;
  input wire [LEN_W-1:0] close_length;
  input wire [BRU_DEST_W-1:0] close_dest;
  input wire [BRU_LEN_W-1:0] close_payload_size;
  input wire close_trunc;
  input wire close_error;
  input wire refuse_valid;  // event refused at its first beat
  input wire [STREAM_W-1:0] refuse_stream;
  input wire [BRU_DEST_W-1:0] refuse_dest;  // binding at the refused event's start
  input wire pop_valid;  // last fragment of the head event cut
  input wire [STREAM_W-1:0] pop_stream;
  output wire [STREAMS*DESC_COUNT_W-1:0] closed_count;
  output wire [STREAMS-1:0] queue_room;
  output wire [STREAMS-1:0] refused_waiting;  // refused events not yet in the queue
  output wire [STREAMS-1:0] refused_taken;  // a refused event enters the head
  output wire [STREAMS-1:0] head_valid;
  output wire [STREAMS-1:0] head_load;  // head flops take a queued event
  output wire [STREAMS*LEN_W-1:0] head_length;
  output wire [STREAMS*BRU_DEST_W-1:0] head_dest;
  output wire [STREAMS*BRU_LEN_W-1:0] head_payload_size;
  output wire [STREAMS-1:0] head_trunc;
  output wire [STREAMS-1:0] head_error;

  // STATE
  reg [STREAMS-1:0] head_valid_reg;
  reg [STREAMS-1:0] refill_reg;  // queued event on its way to the head flops
  reg [STREAMS*DESC_COUNT_W-1:0] closed_reg;  // head, refill and queued events
  reg [STREAMS*DESC_COUNT_W-1:0] queued_reg;  // events in the RAM
  reg [STREAMS*DESC_INDEX_W-1:0] read_index_reg;
  reg [STREAMS*DESC_INDEX_W-1:0] write_index_reg;
  reg refill_valid_reg;
  reg [STREAM_W-1:0] refill_stream_reg;
  reg refill_empty_reg;  // the refill is a refused event, not a RAM word
  reg [BRU_DEST_W-1:0] refill_dest_reg;
  reg [STREAMS*LEN_W-1:0] head_length_reg;
  reg [STREAMS*BRU_DEST_W-1:0] head_dest_reg;
  reg [STREAMS*BRU_LEN_W-1:0] head_size_reg;
  reg [STREAMS-1:0] head_trunc_reg;
  reg [STREAMS-1:0] head_error_reg;

  // Events behind the head, in order, as segments of closed events (in the RAM) and of refused
  // events (empty, held as counts only).
  reg [STREAMS*SEGMENTS*DESC_COUNT_W-1:0] segment_count_reg;
  reg [STREAMS*SEGMENTS-1:0] segment_refused_reg;
  reg [STREAMS*SEGMENT_W-1:0] segment_used_reg;

  // Refused events of a stream, waiting or queued, as runs of one destination each.
  reg [STREAMS*REFUSED_W-1:0] waiting_reg;
  reg [STREAMS*RUNS*REFUSED_W-1:0] run_count_reg;
  reg [STREAMS*RUNS*BRU_DEST_W-1:0] run_dest_reg;
  reg [STREAMS*RUN_W-1:0] run_used_reg;

  // STREAM HITS
  reg [STREAMS-1:0] close_hit;
  reg [STREAMS-1:0] refuse_hit;
  reg [STREAMS-1:0] pop_hit;
  reg [STREAMS-1:0] load_hit;
  integer stream;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      close_hit[stream]  = close_valid && close_stream == stream[STREAM_W-1:0];
      refuse_hit[stream] = refuse_valid && refuse_stream == stream[STREAM_W-1:0];
      pop_hit[stream]    = pop_valid && pop_stream == stream[STREAM_W-1:0];
      load_hit[stream]   = refill_valid_reg && refill_stream_reg == stream[STREAM_W-1:0];
    end
  end

  // PLACEMENT
  // An event goes straight to the head flops only when nothing is behind the head, being
  // refilled or left in the head after this cycle's pop. A refused event enters the queue in
  // any cycle in which its stream has room, beside a close of another stream. A close and a
  // refused event of one stream never meet: a stream with refused events waiting has no
  // event open. A new segment of refused events keeps one segment free for the closed events
  // that may follow it.
  reg [STREAMS-1:0] direct_ok;
  reg [STREAMS-1:0] refill_start_hit;
  reg [STREAMS-1:0] front_refused;
  reg [STREAMS-1:0] admit;
  reg [STREAMS-1:0] admit_direct;
  reg [STREAMS-1:0] close_ram_hit;
  reg [STREAMS-1:0] taken;  // a refused event enters the head
  reg [STREAMS-1:0] taken_reg;
  reg [STREAMS*BRU_DEST_W-1:0] oldest_dest;
  reg [STREAMS*SEGMENTS*DESC_COUNT_W-1:0] segment_count_next;
  reg [STREAMS*SEGMENTS-1:0] segment_refused_next;
  reg [STREAMS*SEGMENT_W-1:0] segment_used_next;
  reg [STREAMS*REFUSED_W-1:0] waiting_next;
  reg [STREAMS*RUNS*REFUSED_W-1:0] run_count_next;
  reg [STREAMS*RUNS*BRU_DEST_W-1:0] run_dest_next;
  reg [STREAMS*RUN_W-1:0] run_used_next;

  reg [SEGMENTS*DESC_COUNT_W-1:0] counts;
  reg [SEGMENTS-1:0] kinds;
  reg [SEGMENT_W-1:0] used;
  reg enqueue;
  reg enqueue_refused;
  reg [REFUSED_W-1:0] waiting;
  reg [RUNS*REFUSED_W-1:0] run_counts;
  reg [RUNS*BRU_DEST_W-1:0] run_dests;
  reg [RUN_W-1:0] runs_used;
  reg fits;
  reg tail_refused;
  reg tail_grows;
  reg [REFUSED_W-1:0] count_first;
  reg [REFUSED_W-1:0] count_second;
  reg [BRU_DEST_W-1:0] dest_first;
  reg [BRU_DEST_W-1:0] dest_second;
  reg consume;
  reg drop;
  reg joins;
  reg opens;
  reg [RUN_W-1:0] runs_left;
  integer position;

  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      counts = segment_count_reg[stream*SEGMENTS*DESC_COUNT_W+:SEGMENTS*DESC_COUNT_W];
      kinds = segment_refused_reg[stream*SEGMENTS+:SEGMENTS];
      used = segment_used_reg[stream*SEGMENT_W+:SEGMENT_W];
      waiting = waiting_reg[stream*REFUSED_W+:REFUSED_W];
      run_counts = run_count_reg[stream*RUNS*REFUSED_W+:RUNS*REFUSED_W];
      run_dests = run_dest_reg[stream*RUNS*BRU_DEST_W+:RUNS*BRU_DEST_W];
      runs_used = run_used_reg[stream*RUN_W+:RUN_W];

      // head
      direct_ok[stream] = used == {SEGMENT_W{1'b0}} && !refill_reg[stream] &&
          !(head_valid_reg[stream] && !pop_hit[stream]);
      refill_start_hit[stream] = pop_hit[stream] && used != {SEGMENT_W{1'b0}};
      front_refused[stream] = kinds[0];
      oldest_dest[stream*BRU_DEST_W+:BRU_DEST_W] = run_dests[BRU_DEST_W-1:0];

      // the front segment gives the next head
      if (refill_start_hit[stream]) begin
        if (counts[DESC_COUNT_W-1:0] == COUNT_ONE) begin
          counts = counts >> DESC_COUNT_W;
          kinds  = kinds >> 1;
          used   = used - SEGMENT_ONE;
        end else begin
          counts[DESC_COUNT_W-1:0] = counts[DESC_COUNT_W-1:0] - COUNT_ONE;
        end
      end

      tail_refused = 1'b0;
      for (position = 0; position < SEGMENTS; position = position + 1) begin
        if (used == position[SEGMENT_W-1:0] + SEGMENT_ONE) begin
          tail_refused = kinds[position];
        end
      end

      // refused events waiting for room
      fits = direct_ok[stream] || tail_refused || used <= SEGMENT_SPARE;
      admit[stream] = waiting != REFUSED_ZERO && !close_hit[stream] &&
          closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <= COUNT_ROOM && fits;
      admit_direct[stream] = admit[stream] && direct_ok[stream];
      close_ram_hit[stream] = close_hit[stream] && !direct_ok[stream];

      // the tail segment takes a closed event for the RAM or a refused event
      enqueue = close_ram_hit[stream] || (admit[stream] && !direct_ok[stream]);
      enqueue_refused = admit[stream];
      tail_grows = used != {SEGMENT_W{1'b0}} && tail_refused == enqueue_refused;
      if (enqueue) begin
        for (position = 0; position < SEGMENTS; position = position + 1) begin
          if (tail_grows && used == position[SEGMENT_W-1:0] + SEGMENT_ONE) begin
            counts[position*DESC_COUNT_W+:DESC_COUNT_W] =
                counts[position*DESC_COUNT_W+:DESC_COUNT_W] + COUNT_ONE;
          end
          if (!tail_grows && used == position[SEGMENT_W-1:0]) begin
            counts[position*DESC_COUNT_W+:DESC_COUNT_W] = COUNT_ONE;
            kinds[position] = enqueue_refused;
          end
        end
        if (!tail_grows) begin
          used = used + SEGMENT_ONE;
        end
      end

      // runs: a refused event entering the head is the oldest one, and a refused event joins
      // the newest run or opens one. Every count the runs can take is formed from the
      // registers beside the control, so each stage holds one add. The head takes its
      // destination at once and the run count drops a cycle later, which keeps the cut
      // request off the counts. Two refused events reach the head of one stream at least
      // three cycles apart, because a cut of a new head waits for its ready to be recomputed.
      taken[stream] = (refill_start_hit[stream] && front_refused[stream]) || admit_direct[stream];
      count_first = run_counts[REFUSED_W-1:0];
      count_second = run_counts[RUNS*REFUSED_W-1-:REFUSED_W];
      dest_first = run_dests[BRU_DEST_W-1:0];
      dest_second = run_dests[RUNS*BRU_DEST_W-1-:BRU_DEST_W];
      consume = taken_reg[stream];
      drop = consume && count_first == REFUSED_ONE;
      runs_left = drop ? runs_used - RUN_ONE : runs_used;
      // An event refused while runs of two other destinations are held joins the newer run.
      joins = refuse_hit[stream] && runs_left != {RUN_W{1'b0}} &&
          (runs_left == RUN_FULL || (drop ? dest_second : dest_first) == refuse_dest);
      opens = refuse_hit[stream] && !joins;
      if (runs_used == RUN_FULL && drop) begin
        run_counts[REFUSED_W-1:0] = joins ? count_second + REFUSED_ONE : count_second;
        run_dests[BRU_DEST_W-1:0] = dest_second;
      end else if (runs_left == RUN_ONE && joins) begin
        run_counts[REFUSED_W-1:0] = consume ? count_first : count_first + REFUSED_ONE;
      end else if (runs_left == {RUN_W{1'b0}} && opens) begin
        run_counts[REFUSED_W-1:0] = REFUSED_ONE;
        run_dests[BRU_DEST_W-1:0] = refuse_dest;
      end else if (consume) begin
        run_counts[REFUSED_W-1:0] = count_first - REFUSED_ONE;
      end
      if (runs_left == RUN_ONE && opens) begin
        run_counts[RUNS*REFUSED_W-1-:REFUSED_W]  = REFUSED_ONE;
        run_dests[RUNS*BRU_DEST_W-1-:BRU_DEST_W] = refuse_dest;
      end else if (runs_left == RUN_FULL && joins) begin
        run_counts[RUNS*REFUSED_W-1-:REFUSED_W] = count_second + REFUSED_ONE;
      end
      runs_used = opens ? runs_left + RUN_ONE : runs_left;

      // a refusal and an admission of one stream in one cycle cancel out
      if (refuse_hit[stream] && !admit[stream]) begin
        waiting = waiting + REFUSED_ONE;
      end else if (admit[stream] && !refuse_hit[stream]) begin
        waiting = waiting - REFUSED_ONE;
      end

      segment_count_next[stream*SEGMENTS*DESC_COUNT_W+:SEGMENTS*DESC_COUNT_W] = counts;
      segment_refused_next[stream*SEGMENTS+:SEGMENTS] = kinds;
      segment_used_next[stream*SEGMENT_W+:SEGMENT_W] = used;
      waiting_next[stream*REFUSED_W+:REFUSED_W] = waiting;
      run_count_next[stream*RUNS*REFUSED_W+:RUNS*REFUSED_W] = run_counts;
      run_dest_next[stream*RUNS*BRU_DEST_W+:RUNS*BRU_DEST_W] = run_dests;
      run_used_next[stream*RUN_W+:RUN_W] = runs_used;
    end
  end

  // DESCRIPTOR RAM
  // The RAM is read on every pop, so the cut request reaches its pins through the pop alone.
  // The word is used only when the head refills from a closed event.
  wire close_to_ram = close_valid && !direct_ok[close_stream];
  wire refill_start = pop_valid && refill_start_hit[pop_stream];
  wire refill_read = refill_start && !front_refused[pop_stream];
  wire [DESC_W-1:0] close_desc = {
    close_length, close_dest, close_payload_size, close_trunc, close_error
  };
  wire [DESC_W-1:0] refill_desc;

  bru_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(RAM_DEPTH)
  ) desc_ram (
      .clk          (clk),
      .rst          (rst),
      .write_enable (close_to_ram),
      .write_address({close_stream, write_index_reg[close_stream*DESC_INDEX_W+:DESC_INDEX_W]}),
      .write_data   (close_desc),
      .read_enable  (pop_valid),
      .read_address ({pop_stream, read_index_reg[pop_stream*DESC_INDEX_W+:DESC_INDEX_W]}),
      .read_data    (refill_desc)
  );

  wire [LEN_W-1:0] refill_length;
  wire [BRU_DEST_W-1:0] refill_dest;
  wire [BRU_LEN_W-1:0] refill_size;
  wire refill_trunc;
  wire refill_error;

  assign {refill_length, refill_dest, refill_size, refill_trunc, refill_error} = refill_desc;

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= {STREAMS{1'b0}};
      refill_reg <= {STREAMS{1'b0}};
      closed_reg <= {(STREAMS * DESC_COUNT_W) {1'b0}};
      queued_reg <= {(STREAMS * DESC_COUNT_W) {1'b0}};
      read_index_reg <= {(STREAMS * DESC_INDEX_W) {1'b0}};
      write_index_reg <= {(STREAMS * DESC_INDEX_W) {1'b0}};
      refill_valid_reg <= 1'b0;
      segment_count_reg <= {(STREAMS * SEGMENTS * DESC_COUNT_W) {1'b0}};
      segment_refused_reg <= {(STREAMS * SEGMENTS) {1'b0}};
      segment_used_reg <= {(STREAMS * SEGMENT_W) {1'b0}};
      waiting_reg <= {(STREAMS * REFUSED_W) {1'b0}};
      run_count_reg <= {(STREAMS * RUNS * REFUSED_W) {1'b0}};
      run_dest_reg <= {(STREAMS * RUNS * BRU_DEST_W) {1'b0}};
      run_used_reg <= {(STREAMS * RUN_W) {1'b0}};
      taken_reg <= {STREAMS{1'b0}};
    end else begin
      refill_valid_reg <= refill_start;
      segment_count_reg <= segment_count_next;
      segment_refused_reg <= segment_refused_next;
      segment_used_reg <= segment_used_next;
      waiting_reg <= waiting_next;
      run_count_reg <= run_count_next;
      run_dest_reg <= run_dest_next;
      run_used_reg <= run_used_next;
      taken_reg <= taken;
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        if ((close_hit[stream] || admit[stream]) && !pop_hit[stream]) begin
          closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <=
              closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] + COUNT_ONE;
        end else if (pop_hit[stream] && !(close_hit[stream] || admit[stream])) begin
          closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <=
              closed_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] - COUNT_ONE;
        end
        if (close_ram_hit[stream] && !(pop_hit[stream] && refill_read)) begin
          queued_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <=
              queued_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] + COUNT_ONE;
        end else if (pop_hit[stream] && refill_read && !close_ram_hit[stream]) begin
          queued_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] <=
              queued_reg[stream*DESC_COUNT_W+:DESC_COUNT_W] - COUNT_ONE;
        end
        if (close_ram_hit[stream]) begin
          write_index_reg[stream*DESC_INDEX_W+:DESC_INDEX_W] <=
              write_index_reg[stream*DESC_INDEX_W+:DESC_INDEX_W] + INDEX_ONE;
        end
        if (pop_hit[stream] && refill_read) begin
          read_index_reg[stream*DESC_INDEX_W+:DESC_INDEX_W] <=
              read_index_reg[stream*DESC_INDEX_W+:DESC_INDEX_W] + INDEX_ONE;
        end
        if ((close_hit[stream] && direct_ok[stream]) || admit_direct[stream] || load_hit[stream])
        begin
          head_valid_reg[stream] <= 1'b1;
        end else if (pop_hit[stream]) begin
          head_valid_reg[stream] <= 1'b0;
        end
        if (refill_start_hit[stream]) begin
          refill_reg[stream] <= 1'b1;
        end else if (load_hit[stream]) begin
          refill_reg[stream] <= 1'b0;
        end
      end
    end
  end

  // HEAD DATA
  // A refused event is empty and truncated. Its payload size is never used, because it
  // has no byte to cut.
  always @(posedge clk) begin
    if (refill_start) begin
      refill_stream_reg <= pop_stream;
      refill_empty_reg  <= front_refused[pop_stream];
      refill_dest_reg   <= oldest_dest[pop_stream*BRU_DEST_W+:BRU_DEST_W];
    end
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      if (close_hit[stream] && direct_ok[stream]) begin
        head_length_reg[stream*LEN_W+:LEN_W] <= close_length;
        head_dest_reg[stream*BRU_DEST_W+:BRU_DEST_W] <= close_dest;
        head_size_reg[stream*BRU_LEN_W+:BRU_LEN_W] <= close_payload_size;
        head_trunc_reg[stream] <= close_trunc;
        head_error_reg[stream] <= close_error;
      end else if (admit_direct[stream] || (load_hit[stream] && refill_empty_reg)) begin
        head_length_reg[stream*LEN_W+:LEN_W] <= EMPTY_LENGTH;
        head_dest_reg[stream*BRU_DEST_W+:BRU_DEST_W] <= admit_direct[stream] ?
            oldest_dest[stream*BRU_DEST_W+:BRU_DEST_W] : refill_dest_reg;
        head_size_reg[stream*BRU_LEN_W+:BRU_LEN_W] <= EMPTY_SIZE;
        head_trunc_reg[stream] <= 1'b1;
        head_error_reg[stream] <= 1'b0;
      end else if (load_hit[stream]) begin
        head_length_reg[stream*LEN_W+:LEN_W] <= refill_length;
        head_dest_reg[stream*BRU_DEST_W+:BRU_DEST_W] <= refill_dest;
        head_size_reg[stream*BRU_LEN_W+:BRU_LEN_W] <= refill_size;
        head_trunc_reg[stream] <= refill_trunc;
        head_error_reg[stream] <= refill_error;
      end
    end
  end

  // OUTPUTS
  genvar lane;
  generate
    for (lane = 0; lane < STREAMS; lane = lane + 1) begin : room
      assign queue_room[lane] = closed_reg[lane*DESC_COUNT_W+:DESC_COUNT_W] <= COUNT_ROOM;
      assign refused_waiting[lane] = waiting_reg[lane*REFUSED_W+:REFUSED_W] != REFUSED_ZERO;
    end
  endgenerate

  assign closed_count = closed_reg;
  assign refused_taken = taken;
  assign head_valid = head_valid_reg;
  assign head_load = load_hit;
  assign head_length = head_length_reg;
  assign head_dest = head_dest_reg;
  assign head_payload_size = head_size_reg;
  assign head_trunc = head_trunc_reg;
  assign head_error = head_error_reg;

endmodule
