module rn_tb;
  import rn_pkg::*;
  import rn_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  rn_cluster_if cluster_if (.clk(clk));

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

  // PAYLOAD PARITY ERRORS
  // A generated partition cannot be indexed from a class, so a request
  // flips one bit of every entry of its partition at the next falling edge.
  logic [NUM_PARTS-1:0] payload_flip_request = '0;
  int payload_flip_bit[NUM_PARTS];

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_payload_flip
    always @(negedge clk)
      if (payload_flip_request[part]) begin
        for (int entry = 0; entry < part_entries(part); entry++)
          u_dut.g_part[part].u_payload.u_ram.mem[entry][payload_flip_bit[part]] ^= 1'b1;
        payload_flip_request[part] = 1'b0;
      end
  end

  // MDU WRITE-SLOT PROBES
  // Sampled in mid-cycle, so that a test reads the values of the cycle it checks
  logic [WBS_SLOTS-1:0] probe_slot_busy;
  slot_claim_t probe_div_claim;
  logic [WBS_SLOTS-1:0] probe_slot_free;

  always @(negedge clk) begin
    probe_slot_busy = u_dut.u_wbsched.wbs_mdu_slot_busy;
    probe_div_claim = u_dut.u_mdu.mdu_wbs_div_claim;
    probe_slot_free = u_dut.u_mdu.mdu_wbs_slot_free;
  end

  // PARTITION GRANT PROBE
  // The grant of every partition to its port, read from u_dut.prt_port_sel
  rn_env probe_env;

  always @(negedge clk) if (probe_env != null) probe_env.probe_grant = u_dut.prt_port_sel;

  // SCRUB, WRITE-PORT AND ERROR-EVENT PROBES
  // A scrub request is taken when valid meets ready
  scrub_req_t probe_scrub_taken;
  scrub_done_t probe_scrub_done;
  wb_t [NUM_WR-1:0] probe_prf_write;
  err_event_t [NUM_PARTS-1:0] probe_err_event;

  always @(negedge clk) begin
    probe_scrub_taken = u_dut.rpl_prf_scrub_req;
    probe_scrub_taken.valid = u_dut.rpl_prf_scrub_req.valid && u_dut.prf_rpl_scrub_ready;
    probe_scrub_done = u_dut.prf_all_scrub_done;
    probe_prf_write = u_dut.wb_r1;
    probe_err_event = u_dut.port_all_err;
  end

  // REGISTER-FILE ERRORS
  // Bits 63 to 0 of a word are data and the bits above are check bits. The
  // arrays are indexed without the class bit.
  class rn_tb_backdoor extends rn_backdoor;
    virtual function logic [WORD_W-1:0] read_prf(preg_t tag);
      if (tag_is_fp(tag)) return fp_word(tag);
      return u_dut.u_prf.u_array.mem[tag_idx(tag)];
    endfunction

    virtual function void flip_prf_bits(preg_t tag, logic [WORD_W-1:0] flip);
      if (tag_is_fp(tag)) flip_fp_word(tag, flip);
      else u_dut.u_prf.u_array.mem[tag_idx(tag)] = u_dut.u_prf.u_array.mem[tag_idx(tag)] ^ flip;
    endfunction

    virtual function void flip_payload_bit(int part, int bit_index);
      payload_flip_bit[part] = bit_index;
      payload_flip_request[part] = 1'b1;
    endfunction

    virtual function logic [WBS_SLOTS-1:0] mdu_slot_busy();
      return probe_slot_busy;
    endfunction

    virtual function slot_claim_t mdu_div_claim();
      return probe_div_claim;
    endfunction

    virtual function logic [WBS_SLOTS-1:0] mdu_slot_free();
      return probe_slot_free;
    endfunction

    virtual function bit has_scrub_probes();
      return 1'b1;
    endfunction

    virtual function scrub_req_t scrub_taken();
      return probe_scrub_taken;
    endfunction

    virtual function scrub_done_t scrub_done();
      return probe_scrub_done;
    endfunction

    virtual function wb_t prf_write(int port);
      return probe_prf_write[port];
    endfunction

    virtual function err_event_t err_event(int port);
      return probe_err_event[port];
    endfunction
  endclass

  // FP REGISTER FILE
  function automatic logic [WORD_W-1:0] fp_word(preg_t tag);
    return u_dut.u_fprf.u_array.mem[tag_idx(tag)];
  endfunction

  function automatic void flip_fp_word(preg_t tag, logic [WORD_W-1:0] flip);
    u_dut.u_fprf.u_array.mem[tag_idx(tag)] = u_dut.u_fprf.u_array.mem[tag_idx(tag)] ^ flip;
  endfunction

  // TEST
  initial begin
    rn_env env;
    rn_test test;
    rn_tb_backdoor backdoor;
    int unsigned seed;
    string name;

    seed = 1;
    name = "random";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", name));
    void'($urandom(seed));

    cluster_if.ren_dsp_valid = 1'b0;
    cluster_if.ren_dsp_group = '0;
    cluster_if.rob_cls_flush = '0;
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
    probe_env = env;
    test = create_test(name, env);
    if (test == null) test = create_kill_test(name, env);
    if (test == null) begin
      $display("RN_TEST FAIL %s no test of that name", name);
      $error("unknown test %s", name);
      $finish;
    end
    env.test = test;
    env.book.verbose = $test$plusargs("VERBOSE");
    $display("RN_INFO test %s seed %0d build NUM_ALU %0d ALU_ENTRIES %0d NUM_PREGS %0d NUM_THREADS %0d",
             name, seed, NUM_ALU, ALU_ENTRIES, NUM_PREGS, NUM_THREADS);
    test.configure();
    $display("RN_INFO knobs %s", env.knobs.describe());
    for (int thread = 1; thread < NUM_THREADS; thread++)
      if (env.thread_on(thread))
        $display("RN_INFO thread %0d knobs %s", thread, env.thread_knobs[thread].describe());
    if (env.active_threads() > 1) $display("RN_INFO interleave %s", env.interleave.describe());
    test.run();
    env.finish();
  end
endmodule
