// Top-level testbench around the synthesized netlist, without the backdoor of rn_tb.
module rn_gls_tb;
  import rn_pkg::*;
  import rn_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  rn_cluster_if cluster_if (.clk(clk));

  // The netlist keeps every port at its full width, so the packed structs of
  // the interface connect bit for bit.
  rn_cluster u_dut (
      .clk                (clk),
      .rst_n              (cluster_if.rst_n),
      .ren_dsp_valid      (cluster_if.ren_dsp_valid),
      .ren_dsp_group      (cluster_if.ren_dsp_group),
      .dsp_ren_ready      (cluster_if.dsp_ren_ready),
      .rob_cls_flush      (cluster_if.rob_cls_flush),
      .cls_rob_cmp        (cluster_if.cls_rob_cmp),
      .cls_all_kill_mask  (cluster_if.cls_all_kill_mask),
      .cls_all_clear_mask (cluster_if.cls_all_clear_mask),
      .cls_fe_resolve     (cluster_if.cls_fe_resolve),
      .cls_fe_pc_req      (cluster_if.cls_fe_pc_req),
      .fe_cls_pc_rsp      (cluster_if.fe_cls_pc_rsp),
      .cls_lsu_req        (cluster_if.cls_lsu_req),
      .lsu_cls_rsp        (cluster_if.lsu_cls_rsp),
      .lsu_cls_fill_notice(cluster_if.lsu_cls_fill_notice),
      .cls_lsu_fill_ready (cluster_if.cls_lsu_fill_ready),
      .lsu_cls_fill_data  (cluster_if.lsu_cls_fill_data),
      .cls_lsu_std        (cluster_if.cls_lsu_std),
      .apb_psel           (cluster_if.apb_psel),
      .apb_penable        (cluster_if.apb_penable),
      .apb_pwrite         (cluster_if.apb_pwrite),
      .apb_paddr          (cluster_if.apb_paddr),
      .apb_pwdata         (cluster_if.apb_pwdata),
      .apb_prdata         (cluster_if.apb_prdata),
      .apb_pready         (cluster_if.apb_pready),
      .apb_pslverr        (cluster_if.apb_pslverr),
      .cls_irq            (cluster_if.cls_irq)
  );

  // NO BACKDOOR
  // The arrays and probed nets have no names in the netlist, so a test that
  // reads or flips them stops here instead of passing without its checks.
  class rn_gls_backdoor extends rn_backdoor;
    virtual function logic [WORD_W-1:0] read_prf(preg_t tag);
      $fatal(1, "the netlist has no register-file backdoor");
      return '0;
    endfunction

    virtual function void flip_prf_bits(preg_t tag, logic [WORD_W-1:0] flip);
      $fatal(1, "the netlist has no register-file backdoor");
    endfunction

    virtual function void flip_payload_bit(int part, int bit_index);
      $fatal(1, "the netlist has no payload backdoor");
    endfunction

    // Internal nets of the MDU and write-slot table are gone in the netlist
    virtual function logic [WBS_SLOTS-1:0] mdu_slot_busy();
      $fatal(1, "the netlist has no write-slot probes");
      return '0;
    endfunction

    virtual function slot_claim_t mdu_div_claim();
      $fatal(1, "the netlist has no write-slot probes");
      return '0;
    endfunction

    virtual function logic [WBS_SLOTS-1:0] mdu_slot_free();
      $fatal(1, "the netlist has no write-slot probes");
      return '0;
    endfunction
  endclass

  // TEST
  initial begin
    rn_env env;
    rn_test test;
    rn_gls_backdoor backdoor;
    int unsigned seed;
    string name;

    seed = 1;
    name = "alu_chain";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", name));
    void'($urandom(seed));

    cluster_if.ren_dsp_valid = 1'b0;
    cluster_if.ren_dsp_group = '0;
    cluster_if.rob_cls_flush = 1'b0;
    cluster_if.fe_cls_pc_rsp = '0;
    cluster_if.lsu_cls_rsp = '0;
    cluster_if.lsu_cls_fill_notice = '0;
    cluster_if.lsu_cls_fill_data = '0;
    cluster_if.apb_psel = 1'b0;
    cluster_if.apb_penable = 1'b0;
    cluster_if.apb_pwrite = 1'b0;
    cluster_if.apb_paddr = '0;
    cluster_if.apb_pwdata = '0;

    env = new(cluster_if, name);
    backdoor = new();
    env.backdoor = backdoor;
    test = create_test(name, env);
    if (test == null) begin
      $display("RN_TEST FAIL %s no test of that name", name);
      $error("unknown test %s", name);
      $finish;
    end
    env.test = test;
    $display("RN_INFO netlist test %s seed %0d build NUM_ALU %0d ALU_ENTRIES %0d NUM_PREGS %0d",
             name, seed, NUM_ALU, ALU_ENTRIES, NUM_PREGS);
    test.configure();
    $display("RN_INFO knobs %s", env.knobs.describe());
    test.run();
    env.finish();
  end
endmodule
