interface rn_cluster_if
  import rn_pkg::*;
(
    input logic clk
);
  logic rst_n = 1'b1;

  logic ren_dsp_valid;
  dsp_group_t ren_dsp_group;
  thread_vec_t dsp_ren_ready;

  thread_vec_t rob_cls_flush;
  cmp_t [NUM_CMP-1:0] cls_rob_cmp;

  br_mask_t cls_all_kill_mask;
  br_mask_t cls_all_clear_mask;
  br_resolve_t [NUM_BR_ALU-1:0] cls_fe_resolve;

  pc_req_t [NUM_BR_ALU-1:0] cls_fe_pc_req;
  pc_rsp_t [NUM_BR_ALU-1:0] fe_cls_pc_rsp;

  lsu_req_t [1:0] cls_lsu_req;
  lsu_rsp_t [1:0] lsu_cls_rsp;
  fill_notice_t [1:0] lsu_cls_fill_notice;
  logic [1:0] cls_lsu_fill_ready;
  fill_data_t [1:0] lsu_cls_fill_data;
  std_data_t cls_lsu_std;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic cls_irq;

  // Inputs change just after the edge and outputs are taken just before it
  clocking cb @(posedge clk);
    default input #1step output #0;
    input rst_n;
    output ren_dsp_valid, ren_dsp_group, rob_cls_flush, fe_cls_pc_rsp, lsu_cls_rsp;
    output lsu_cls_fill_notice, lsu_cls_fill_data;
    output apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata;
    input dsp_ren_ready, cls_rob_cmp, cls_all_kill_mask, cls_all_clear_mask, cls_fe_resolve;
    input cls_fe_pc_req, cls_lsu_req, cls_lsu_fill_ready, cls_lsu_std;
    input apb_prdata, apb_pready, apb_pslverr, cls_irq;
  endclocking
endinterface
