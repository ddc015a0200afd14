// Forwarding proof harness for the frame-state pipeline of bru_window, bound into bru_window_pipe.
module bru_window_pipe_formal #(
    parameter WORD_W    = 12,
    parameter GROUP_W   = 8,
    parameter FS_WORD_W = 136,
    parameter DUE_W     = 64
) (
    input logic                    clk,
    input logic                    rst,
    input logic [      WORD_W-1:0] pick_word,
    input logic [     GROUP_W-1:0] pick_group,
    input logic                    modify_valid,
    input logic [      WORD_W-1:0] modify_word,
    input logic [     GROUP_W-1:0] modify_group,
    input logic [   FS_WORD_W-1:0] modify_entry_seen,
    input logic [       DUE_W-1:0] modify_due_seen,
    input logic [   FS_WORD_W-1:0] modify_entry_new,
    input logic [       DUE_W-1:0] modify_due_new,
    input logic                    write_valid,
    input logic [     GROUP_W-1:0] write_group,
    input logic [       DUE_W-1:0] write_due,
    input logic [(1<<GROUP_W)-1:0] summary
);

  // RESET AT START
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // TRACKED WORD AND GROUP
  // Both are free inputs sampled in the first cycle and then held.
  logic [ WORD_W-1:0] tracked_word;
  logic [GROUP_W-1:0] tracked_group;
  always_ff @(posedge clk) begin
    if (!started) begin
      tracked_word  <= pick_word;
      tracked_group <= pick_group;
    end
  end

  // The model keeps the newest value that the modify stage made for the tracked word and group.
  // Every operation is written back, so the next operation on the same word or group must see
  // exactly that value, whichever way it reaches the modify stage.
  logic                 entry_known;
  logic [FS_WORD_W-1:0] entry_model;
  logic                 due_known;
  logic [    DUE_W-1:0] due_model;
  logic                 summary_known;
  logic                 summary_model;

  always_ff @(posedge clk) begin
    if (!started) begin
      entry_known   <= 1'b0;
      due_known     <= 1'b0;
      summary_known <= 1'b0;
    end else if (!rst) begin
      if (modify_valid && modify_word == tracked_word) begin
        entry_known <= 1'b1;
        entry_model <= modify_entry_new;
      end
      if (modify_valid && modify_group == tracked_group) begin
        due_known <= 1'b1;
        due_model <= modify_due_new;
      end
    end
    if (!started || rst) begin
      summary_known <= 1'b0;
    end else if (write_valid && write_group == tracked_group) begin
      summary_known <= 1'b1;
      summary_model <= |write_due;
    end
  end

  always_comb begin
    if (started && !rst && modify_valid) begin
      if (entry_known && modify_word == tracked_word) begin
        entry_forwarded : assert (modify_entry_seen == entry_model);
      end
      if (due_known && modify_group == tracked_group) begin
        due_forwarded : assert (modify_due_seen == due_model);
      end
    end
    if (started && !rst && summary_known) begin
      summary_current : assert (summary[tracked_group] == summary_model);
    end
  end

endmodule

bind bru_window_pipe bru_window_pipe_formal #(
    .WORD_W   (WORD_W),
    .GROUP_W  (GROUP_W),
    .FS_WORD_W(FS_WORD_W),
    .DUE_W    (BRU_BITMAP_W)
) pipe_formal (
    .clk              (clk),
    .rst              (rst),
    .pick_word        (record_op_word),
    .pick_group       (sweep_op_word[WORD_W-1:WORD_W-GROUP_W]),
    .modify_valid     (r4_valid),
    .modify_word      (r4_word),
    .modify_group     (r4_group),
    .modify_entry_seen(entry_r4),
    .modify_due_seen  (due_r4),
    .modify_entry_new (m_entry_word),
    .modify_due_new   (m_due),
    .write_valid      (r5_valid),
    .write_group      (r5_group),
    .write_due        (r5_due),
    .summary          (summary_reg)
);
