// Branch kill and clear, full flush, error log and APB registers.
module rn_recover
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t                  rob_all_flush,
    input br_result_t  [NUM_BR_ALU-1:0] alu_rcv_result,
    input shadow_t                      rpl_all_cancel,
    input err_event_t  [ NUM_PARTS-1:0] port_rcv_err,
    input scrub_done_t                  prf_rcv_scrub_done,
    input scrub_done_t                  fprf_rcv_scrub_done,

    output br_mask_t                      rcv_all_kill_mask,
    output br_mask_t                      rcv_all_clear_mask,
    output br_mask_t    [NUM_THREADS-1:0] rcv_fls_kill_mask,
    output br_mask_t    [NUM_THREADS-1:0] rcv_fls_clear_mask,
    output br_resolve_t [ NUM_BR_ALU-1:0] rcv_fe_resolve,
    output reserve_t                      rcv_dsp_reserve,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  rcv_irq
);

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CORR = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_UNCORR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_PARITY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_INFO = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_DATA = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FP_CORR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FP_UNCORR = 12'h028;

  localparam logic [15:0] ID_BLOCK = 16'h524e;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd1;

  localparam int NUM_KINDS = 4;  // ECC single, ECC double, parity, scrub double
  localparam int KIND_SINGLE = 0;
  localparam int KIND_DOUBLE = 1;
  localparam int KIND_PARITY = 2;
  localparam int KIND_SCRUB = 3;
  localparam int STATUS_LOG_BIT = 8;
  localparam int CTRL_RESERVE_LSB = 8;
  localparam int LOG_FP_BIT = 16;  // LOG_DATA: the register is an FP one

  localparam int CNT_W = 16;
  localparam int NUM_EVENTS = NUM_PARTS + 2;  // every port, then each file's scrub engine
  localparam int EVENT_CNT_W = $clog2(MAX_SRC * NUM_EVENTS + 1);  // single-bit registers

  typedef logic [CNT_W-1:0] count_t;

  typedef struct packed {
    err_kind_e kind;
    part_idx_t part;
    ent_idx_t  idx;
    preg_t     tag;
    ecc_t      syndrome;
    rob_idx_t  rob_idx;
    thread_t   thread;
  } log_t;

  // BRANCH RESOLUTION
  logic    [NUM_BR_ALU-1:0] br_live;
  logic    [NUM_BR_ALU-1:0] br_wrong_path;
  logic    [NUM_BR_ALU-1:0] br_report;
  thread_t [NUM_BR_ALU-1:0] br_thread;

  for (genvar b = 0; b < NUM_BR_ALU; b++) begin : g_branch
    localparam int Other = NUM_BR_ALU - 1 - b;

    assign br_thread[b] = thread_of(alu_rcv_result[b].thread);

    assign br_live[b] = alu_rcv_result[b].valid && !thread_flushed(
        rob_all_flush, br_thread[b]
    ) && !shadow_hit(
        alu_rcv_result[b].shadow, rpl_all_cancel
    );

    // A branch of the same thread under the other branch's mispredicted tag is on its wrong
    // path. Two threads' mispredicts are both reported.
    assign br_wrong_path[b] = br_live[Other] && alu_rcv_result[Other].mispredict &&
        (br_thread[Other] == br_thread[b]) &&
        alu_rcv_result[b].br_mask[alu_rcv_result[Other].br_tag];

    assign br_report[b] = br_live[b] && !br_wrong_path[b];

    always_comb begin
      rcv_fe_resolve[b].valid      = br_report[b];
      rcv_fe_resolve[b].rob_idx    = alu_rcv_result[b].rob_idx;
      rcv_fe_resolve[b].br_tag     = alu_rcv_result[b].br_tag;
      rcv_fe_resolve[b].mispredict = alu_rcv_result[b].mispredict;
      rcv_fe_resolve[b].taken      = alu_rcv_result[b].taken;
      rcv_fe_resolve[b].next_pc    = alu_rcv_result[b].next_pc;
      rcv_fe_resolve[b].thread     = br_thread[b];
    end
  end

  // Kill and clear by thread, so that a flush of one thread mutes only its own bits
  always_comb begin
    rcv_fls_kill_mask  = '0;
    rcv_fls_clear_mask = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int b = 0; b < NUM_BR_ALU; b++) begin
        if (br_report[b] && (int'(br_thread[b]) == t)) begin
          if (alu_rcv_result[b].mispredict) begin
            rcv_fls_kill_mask[t][alu_rcv_result[b].br_tag] = 1'b1;
          end else begin
            rcv_fls_clear_mask[t][alu_rcv_result[b].br_tag] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    rcv_all_kill_mask  = '0;
    rcv_all_clear_mask = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      rcv_all_kill_mask  = rcv_all_kill_mask | rcv_fls_kill_mask[t];
      rcv_all_clear_mask = rcv_all_clear_mask | rcv_fls_clear_mask[t];
    end
  end

  // ERROR EVENTS
  // Every event is registered once before it is counted or logged, because the events come
  // from every port and the counters would otherwise take the wires and the sums in one cycle.
  // Only the fields used here are kept.
  typedef struct packed {
    err_kind_e kind;
    part_idx_t part;
    ent_idx_t idx;
    preg_t tag;
    ecc_t syndrome;
    rob_idx_t rob_idx;
    thread_t thread;
  } event_t;

  event_t [NUM_EVENTS-1:0] event_in;
  logic [NUM_EVENTS-1:0] event_in_valid;
  logic [NUM_EVENTS-1:0][MAX_SRC-1:0] single_in;  // single-bit registers named
  logic [NUM_EVENTS-1:0][MAX_SRC-1:0] single_in_fp;  // and their file
  event_t [NUM_EVENTS-1:0] event_q;
  logic [NUM_EVENTS-1:0] event_valid_q;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      event_in_valid[p] = port_rcv_err[p].valid;
      event_in[p].kind  = port_rcv_err[p].kind;
      single_in[p]      = port_rcv_err[p].single_valid;
      for (int s = 0; s < MAX_SRC; s++) begin
        single_in_fp[p][s] = tag_is_fp(port_rcv_err[p].single_tag[s]);
      end
      event_in[p].part     = port_rcv_err[p].part;
      event_in[p].idx      = port_rcv_err[p].idx;
      event_in[p].tag      = port_rcv_err[p].tag;
      event_in[p].syndrome = port_rcv_err[p].syndrome;
      event_in[p].rob_idx  = port_rcv_err[p].rob_idx;
      event_in[p].thread   = thread_of(port_rcv_err[p].thread);
    end
    event_in_valid[NUM_PARTS] = prf_rcv_scrub_done.valid &&
        (prf_rcv_scrub_done.result == SCRUB_DOUBLE);
    single_in[NUM_PARTS+1:NUM_PARTS] = '0;
    single_in_fp[NUM_PARTS+1:NUM_PARTS] = '0;
    event_in[NUM_PARTS] = '0;
    event_in[NUM_PARTS].kind = ERR_SCRUB_DOUBLE;
    event_in[NUM_PARTS].tag = prf_rcv_scrub_done.tag;
    event_in[NUM_PARTS].syndrome = prf_rcv_scrub_done.syndrome;
    event_in_valid[NUM_PARTS+1] = fprf_rcv_scrub_done.valid &&
        (fprf_rcv_scrub_done.result == SCRUB_DOUBLE);
    event_in[NUM_PARTS+1] = '0;
    event_in[NUM_PARTS+1].kind = ERR_SCRUB_DOUBLE;
    event_in[NUM_PARTS+1].tag = fprf_rcv_scrub_done.tag;
    event_in[NUM_PARTS+1].syndrome = fprf_rcv_scrub_done.syndrome;
  end

  // Uncorrectable events are sorted by file, and single-bit registers and
  // parity events picked out, on the way into the register, so that every
  // counter starts from flops.
  logic [NUM_EVENTS-1:0] uncorr_in;
  logic [NUM_EVENTS-1:0] uncorr_int_q;
  logic [NUM_EVENTS-1:0] uncorr_fp_q;
  logic [NUM_EVENTS-1:0] parity_q;
  logic [MAX_SRC*NUM_EVENTS-1:0] single_int_q;  // single-bit registers by file
  logic [MAX_SRC*NUM_EVENTS-1:0] single_fp_q;

  always_comb begin
    for (int e = 0; e < NUM_EVENTS; e++) begin
      uncorr_in[e] = event_in_valid[e] &&
          (event_in[e].kind == ERR_ECC_DOUBLE || event_in[e].kind == ERR_SCRUB_DOUBLE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= '0;
      uncorr_int_q  <= '0;
      uncorr_fp_q   <= '0;
      parity_q      <= '0;
      single_int_q  <= '0;
      single_fp_q   <= '0;
    end else begin
      event_valid_q <= event_in_valid;
      for (int e = 0; e < NUM_EVENTS; e++) begin
        uncorr_int_q[e] <= uncorr_in[e] && !tag_is_fp(event_in[e].tag);
        uncorr_fp_q[e]  <= uncorr_in[e] && tag_is_fp(event_in[e].tag);
        parity_q[e]     <= event_in_valid[e] && (event_in[e].kind == ERR_PARITY);
        for (int s = 0; s < MAX_SRC; s++) begin
          single_int_q[MAX_SRC*e+s] <= event_in_valid[e] && single_in[e][s] && !single_in_fp[e][s];
          single_fp_q[MAX_SRC*e+s]  <= event_in_valid[e] && single_in[e][s] && single_in_fp[e][s];
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_event
    always_ff @(posedge clk) begin
      if (event_in_valid[e]) event_q[e] <= event_in[e];
    end
  end

  // COUNTS
  // Register-file errors count by file: the class bit of the register names it.
  // An uncorrectable event counts in the file of its logged register.
  logic [NUM_KINDS-1:0][NUM_EVENTS-1:0] kind_hits;
  logic [NUM_KINDS-1:0] kind_seen;
  logic single_seen;
  logic single_int_seen;
  logic single_fp_seen;
  logic uncorr_int_seen;
  logic uncorr_fp_seen;
  logic [EVENT_CNT_W-1:0] count_single;
  logic [EVENT_CNT_W-1:0] count_fp_single;
  logic [EVENT_CNT_W-1:0] count_uncorr;
  logic [EVENT_CNT_W-1:0] count_fp_uncorr;
  logic [EVENT_CNT_W-1:0] count_parity;

  // A single-bit register counts whatever the kind of its event.
  always_comb begin
    for (int e = 0; e < NUM_EVENTS; e++) begin
      kind_hits[KIND_SINGLE][e] = event_valid_q[e] && (event_q[e].kind == ERR_ECC_SINGLE);
      kind_hits[KIND_DOUBLE][e] = event_valid_q[e] && (event_q[e].kind == ERR_ECC_DOUBLE);
      kind_hits[KIND_PARITY][e] = event_valid_q[e] && (event_q[e].kind == ERR_PARITY);
      kind_hits[KIND_SCRUB][e]  = event_valid_q[e] && (event_q[e].kind == ERR_SCRUB_DOUBLE);
    end
    for (int k = 0; k < NUM_KINDS; k++) kind_seen[k] = |kind_hits[k];
    single_int_seen = |single_int_q;
    single_fp_seen = |single_fp_q;
    single_seen = single_int_seen || single_fp_seen;
    uncorr_int_seen = |uncorr_int_q;
    uncorr_fp_seen = |uncorr_fp_q;
    count_single = EVENT_CNT_W'($countones(single_int_q));
    count_fp_single = EVENT_CNT_W'($countones(single_fp_q));
    count_uncorr = EVENT_CNT_W'($countones(uncorr_int_q));
    count_fp_uncorr = EVENT_CNT_W'($countones(uncorr_fp_q));
    count_parity = EVENT_CNT_W'($countones(parity_q));
  end

  // The lowest event index wins the log, so the scrub engine comes after every port.
  logic any_event;
  log_t first_event;

  always_comb begin
    any_event   = |event_valid_q;
    first_event = '0;
    for (int e = NUM_EVENTS - 1; e >= 0; e--) begin
      if (event_valid_q[e]) begin
        first_event = '{
            kind: event_q[e].kind,
            part: event_q[e].part,
            idx: event_q[e].idx,
            tag: event_q[e].tag,
            syndrome: event_q[e].syndrome,
            rob_idx: event_q[e].rob_idx,
            thread: event_q[e].thread
        };
      end
    end
  end

  // APB ACCESS
  logic apb_ready_q;
  logic apb_access;
  logic apb_write;
  logic addr_mapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) apb_ready_q <= 1'b0;
    else apb_ready_q <= 1'b1;
  end

  assign apb_pready = apb_ready_q;
  assign apb_access = apb_psel && apb_penable && apb_ready_q;
  assign apb_write  = apb_access && apb_pwrite;

  always_comb begin
    unique case (apb_paddr)
      ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_CNT_CORR, ADDR_CNT_UNCORR, ADDR_CNT_PARITY,
          ADDR_LOG_CLEAR, ADDR_LOG_INFO, ADDR_LOG_DATA, ADDR_CNT_FP_CORR, ADDR_CNT_FP_UNCORR:
      addr_mapped = 1'b1;
      default: addr_mapped = 1'b0;
    endcase
  end

  assign apb_pslverr = apb_access && !addr_mapped;

  logic wr_ctrl;
  logic wr_status;
  logic wr_cnt_corr;
  logic wr_cnt_uncorr;
  logic wr_cnt_parity;
  logic wr_log_clear;
  logic wr_cnt_fp_corr;
  logic wr_cnt_fp_uncorr;

  assign wr_ctrl          = apb_write && (apb_paddr == ADDR_CTRL);
  assign wr_status        = apb_write && (apb_paddr == ADDR_STATUS);
  assign wr_cnt_corr      = apb_write && (apb_paddr == ADDR_CNT_CORR);
  assign wr_cnt_uncorr    = apb_write && (apb_paddr == ADDR_CNT_UNCORR);
  assign wr_cnt_parity    = apb_write && (apb_paddr == ADDR_CNT_PARITY);
  assign wr_log_clear     = apb_write && (apb_paddr == ADDR_LOG_CLEAR);
  assign wr_cnt_fp_corr   = apb_write && (apb_paddr == ADDR_CNT_FP_CORR);
  assign wr_cnt_fp_uncorr = apb_write && (apb_paddr == ADDR_CNT_FP_UNCORR);

  // CONTROL
  logic     [NUM_KINDS-1:0] ctrl_irq_en_q;
  reserve_t                 ctrl_reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctrl_irq_en_q <= '0;
    else if (wr_ctrl) ctrl_irq_en_q <= apb_pwdata[NUM_KINDS-1:0];
  end

  // With one thread there is nothing to reserve against, so the field reads as zero.
  if (NUM_THREADS > 1) begin : g_reserve
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) ctrl_reserve_q <= '0;
      else if (wr_ctrl) ctrl_reserve_q <= apb_pwdata[CTRL_RESERVE_LSB+:RESERVE_W];
    end
  end else begin : g_no_reserve
    assign ctrl_reserve_q = '0;
  end

  assign rcv_dsp_reserve = ctrl_reserve_q;

  // STATUS
  // An error in the cycle of a clearing write sets its bit again, so none is missed.
  logic [NUM_KINDS-1:0] status_q;
  logic [NUM_KINDS-1:0] status_clear;
  logic [NUM_KINDS-1:0] status_seen;

  // A single-bit register named beside another kind of error sets ECC_SINGLE too.
  always_comb begin
    status_seen              = kind_seen;
    status_seen[KIND_SINGLE] = kind_seen[KIND_SINGLE] || single_seen;
  end

  assign status_clear = wr_status ? apb_pwdata[NUM_KINDS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_q <= '0;
    else if (wr_status || (|status_seen)) status_q <= (status_q & ~status_clear) | status_seen;
  end

  assign rcv_irq = |(status_q & ctrl_irq_en_q);

  // COUNTERS
  // A clearing write takes the events of its cycle alone. The add does not wait
  // for the address decode, which arrives late from the bus.
  function automatic count_t count_next(count_t count, logic clear, logic [EVENT_CNT_W-1:0] added);
    logic [CNT_W:0] sum;
    sum = {1'b0, count} + (CNT_W + 1)'(added);
    if (clear) return CNT_W'(added);
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  count_t cnt_corr_q;
  count_t cnt_uncorr_q;
  count_t cnt_parity_q;
  count_t cnt_fp_corr_q;
  count_t cnt_fp_uncorr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_corr_q      <= '0;
      cnt_uncorr_q    <= '0;
      cnt_parity_q    <= '0;
      cnt_fp_corr_q   <= '0;
      cnt_fp_uncorr_q <= '0;
    end else begin
      if (wr_cnt_corr || single_int_seen) begin
        cnt_corr_q <= count_next(cnt_corr_q, wr_cnt_corr, count_single);
      end
      if (wr_cnt_uncorr || uncorr_int_seen) begin
        cnt_uncorr_q <= count_next(cnt_uncorr_q, wr_cnt_uncorr, count_uncorr);
      end
      if (wr_cnt_fp_corr || single_fp_seen) begin
        cnt_fp_corr_q <= count_next(cnt_fp_corr_q, wr_cnt_fp_corr, count_fp_single);
      end
      if (wr_cnt_fp_uncorr || uncorr_fp_seen) begin
        cnt_fp_uncorr_q <= count_next(cnt_fp_uncorr_q, wr_cnt_fp_uncorr, count_fp_uncorr);
      end
      if (wr_cnt_parity || (|parity_q)) begin
        cnt_parity_q <= count_next(cnt_parity_q, wr_cnt_parity, count_parity);
      end
    end
  end

  // FIRST-ERROR LOG
  // A clear and a new error in one cycle leave the new error logged.
  logic log_valid_q;
  log_t log_q;
  logic log_clear;
  logic log_take;

  assign log_clear = (wr_status && apb_pwdata[STATUS_LOG_BIT]) || (wr_log_clear && apb_pwdata[0]);
  assign log_take  = any_event && (!log_valid_q || log_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_valid_q <= 1'b0;
    else if (log_take || log_clear) log_valid_q <= log_take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_q <= '0;
    else if (log_take) log_q <= first_event;
  end

  // READ DATA
  logic [APB_DATA_W-1:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (apb_paddr)
      ADDR_ID:            read_data = {ID_BLOCK, ID_MAJOR, ID_MINOR};
      ADDR_CTRL: begin
        read_data[NUM_KINDS-1:0]               = ctrl_irq_en_q;
        read_data[CTRL_RESERVE_LSB+:RESERVE_W] = ctrl_reserve_q;
      end
      ADDR_STATUS: begin
        read_data[NUM_KINDS-1:0]  = status_q;
        read_data[STATUS_LOG_BIT] = log_valid_q;
      end
      ADDR_CNT_CORR:      read_data[CNT_W-1:0] = cnt_corr_q;
      ADDR_CNT_UNCORR:    read_data[CNT_W-1:0] = cnt_uncorr_q;
      ADDR_CNT_PARITY:    read_data[CNT_W-1:0] = cnt_parity_q;
      ADDR_CNT_FP_CORR:   read_data[CNT_W-1:0] = cnt_fp_corr_q;
      ADDR_CNT_FP_UNCORR: read_data[CNT_W-1:0] = cnt_fp_uncorr_q;
      ADDR_LOG_INFO: begin
        if (log_valid_q) begin
          read_data[2:0]   = log_q.kind;
          read_data[7:4]   = log_q.part;
          read_data[12:8]  = log_q.idx;
          read_data[23:16] = log_q.rob_idx;
          read_data[24]    = log_q.thread;
          read_data[31]    = 1'b1;
        end
      end
      ADDR_LOG_DATA: begin
        if (log_valid_q) begin
          read_data[PREG_IDX_W-1:0] = tag_idx(log_q.tag);
          read_data[15:8]           = log_q.syndrome;
          read_data[LOG_FP_BIT]     = tag_is_fp(log_q.tag);
        end
      end
      default:            read_data = '0;
    endcase
  end

  assign apb_prdata = (apb_psel && !apb_pwrite) ? read_data : '0;

endmodule
