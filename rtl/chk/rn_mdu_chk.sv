// Assertions on the MDU port.
module rn_mdu_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     rob_all_flush,
    input br_mask_t rcv_all_kill_mask,

    input logic         [2:0] mul_live,
    input logic               div_last,
    input logic               div_launch,
    input logic               div_busy,
    input logic               div_start,
    input bus_t               mdu_all_bus,
    input tag_valid_t         mdu_all_wb_ex,
    input wb_t                mdu_all_wb_r1,
    input cmp_t               mdu_rob_cmp,
    input ent_release_t [1:0] mdu_prt_release,
    input ent_revert_t  [1:0] mdu_prt_revert,
    input port_open_t         mdu_prt_open
);

  logic quiet;

  assign quiet = !rob_all_flush && (rcv_all_kill_mask == '0);

  // ONE WRITER PER R1 SLOT
  a_single_r1_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(mul_live[2] && div_last));

  // DIVIDER TIMING
  // A launch needs a divide that entered the divider in an earlier cycle,
  // which puts it no earlier than S+3.
  a_divide_launch_late :
  assert property (@(posedge clk) disable iff (!rst_n) div_launch |-> div_busy);

  a_divide_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);

  // BROADCAST AHEAD OF THE WRITE
  a_write_follows_bus :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_all_wb_r1.valid |-> $past(
      mdu_all_bus.valid, 2
  ) && ($past(
      mdu_all_bus.tag, 2
  ) == mdu_all_wb_r1.tag));

  a_bus_reaches_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mdu_all_bus.valid && quiet) ##1 quiet ##1 quiet |->
        mdu_all_wb_r1.valid && (mdu_all_wb_r1.tag == $past(
      mdu_all_bus.tag, 2
  )));

  a_wb_ex_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_all_wb_r1.valid |-> $past(
      mdu_all_wb_ex.valid
  ) && ($past(
      mdu_all_wb_ex.tag
  ) == mdu_all_wb_r1.tag));

  a_bus_shadow_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_all_bus.valid |-> mdu_all_bus.shadow == '0);

  // COMPLETION
  a_release_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_prt_release[0].valid == mdu_rob_cmp.valid);

  a_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mdu_prt_release[1].valid && !mdu_prt_revert[1].valid);

  a_mcheck_writes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_rob_cmp.valid && mdu_rob_cmp.mcheck |-> mdu_rob_cmp.data == '0);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mdu_rob_cmp.valid,
        mdu_all_wb_r1.valid,
        mdu_all_bus.valid,
        mdu_all_wb_ex.valid,
        mdu_prt_revert[0].valid,
        mdu_prt_open.mul_open,
        mdu_prt_open.div_open
      }
  ));

endmodule

bind rn_mdu rn_mdu_chk u_mdu_chk (.*);
