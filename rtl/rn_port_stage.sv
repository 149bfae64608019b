// Stage register of a port record, with flush, kill, cancel, clear and confirm applied on entry.
module rn_port_stage
  import rn_pkg::*;
#(
    parameter int REC_W = BR_MASK_W + SHADOW_W + 1,
    parameter bit LATE_KILL = 1'b0,  // grant stage: kill of the load cycle applied from a flop copy
    parameter bit ENTRY_CANCEL = 1'b1,  // drop a record whose shadow meets the cancel of its load cycle
    parameter bit LOAD_ALWAYS = 1'b0  // record flops load every cycle, valid or not
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t rpl_all_cancel,
    input shadow_t rpl_all_confirm,

    input logic prev_valid,
    input thread_t prev_thread,  // flush of this thread drops the record
    input logic [REC_W-1:0] prev_rec,  // ends with the branch mask, then the shadow

    output logic             stage_load,     // enable of the port's own fields of this stage
    output logic             stage_valid_q,
    output logic [REC_W-1:0] stage_rec_q
);

  localparam int CtlW = REC_W - BR_MASK_W - SHADOW_W;

  typedef struct packed {
    logic [CtlW-1:0] ctl;
    br_mask_t        br_mask;
    shadow_t         shadow;
  } rec_t;

  rec_t prev;
  rec_t next;
  rec_t stage_q;

  // SQUASH ON ENTRY
  // A grant stage leaves the kill off its load, so that the kill compare does not
  // follow the partition's pick. The kill of the load cycle is registered and drops
  // the record here one cycle later, before it reads, sends or reserves anything.
  // A grant stage tests no flush or cancel, because the partition grants no entry of
  // a flushed thread and none whose select shadow meets the cancel.
  logic entry_killed;
  logic entry_squashed;

  assign prev = prev_rec;
  assign entry_killed = !LATE_KILL && br_killed(prev.br_mask, rcv_all_kill_mask);

  if (LATE_KILL) begin : g_grant_entry
    logic unused_inputs;

    assign entry_squashed = 1'b0;
    assign unused_inputs  = ^{rob_all_flush, prev_thread, rpl_all_cancel};
  end else begin : g_squash_entry
    assign entry_squashed = thread_flushed(
        rob_all_flush, prev_thread
    ) || (ENTRY_CANCEL && shadow_hit(
        prev.shadow, rpl_all_cancel
    ));
  end

  assign stage_load = prev_valid && !entry_squashed && !entry_killed;

  // CLEAR AND CONFIRM
  always_comb begin
    next         = prev;
    next.br_mask = br_cleared(prev.br_mask, rcv_all_clear_mask);
    next.shadow  = shadow_confirmed(prev.shadow, rpl_all_confirm);
  end

  // STAGE FLOPS
  logic load_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_valid_q <= 1'b0;
    else load_valid_q <= stage_load;
  end

  // The record loads on every valid entry, squashed or not, so that the late cancel
  // and kill reach only the valid flop and not every enable of the record.
  // A stage behind a partition pick may load every cycle instead, so that the
  // grant does not drive the enable of the whole record.
  always_ff @(posedge clk) begin
    if (prev_valid || LOAD_ALWAYS) stage_q <= next;
  end

  assign stage_rec_q = stage_q;

  // LATE KILL
  if (LATE_KILL) begin : g_late_kill
    br_mask_t load_kill_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) load_kill_q <= '0;
      else load_kill_q <= rcv_all_kill_mask;
    end

    assign stage_valid_q = load_valid_q && !br_killed(stage_q.br_mask, load_kill_q);
  end else begin : g_entry_kill
    assign stage_valid_q = load_valid_q;
  end

endmodule
