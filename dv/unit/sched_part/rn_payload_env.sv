module rn_payload_env
  import rn_pkg::*;
#(
    parameter int ENV_ID      = 0,
    parameter int NUM_ENTRIES = 24
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    input  int   num_cycles,
    output logic done,
    output int   errors
);

  localparam int MaxErrors = 10;

  // DUT
  pld_write_t [DISPATCH_WIDTH-1:0] write;
  ent_idx_t                        read_idx;
  payload_t                        read_data;
  logic                            read_perr;

  rn_payload #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_payload (
      .clk             (clk),
      .rst_n           (rst_n),
      .dsp_pld_write   (write),
      .port_pld_rd_idx (read_idx),
      .pld_port_rd_data(read_data),
      .pld_port_rd_perr(read_perr)
  );

  // MODEL
  // Only words written since the last reset are read, because the RAM keeps
  // no reset value.
  payload_t model_data   [NUM_ENTRIES];
  bit       model_written[NUM_ENTRIES];
  bit       model_flipped[NUM_ENTRIES];
  int       reads_checked;
  int       parity_errors_seen;

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxErrors) $error("payload %0d: %s", ENV_ID, text);
  endfunction

  function automatic payload_t random_payload();
    return payload_t'({$urandom, $urandom});
  endfunction

  // CHECK
  task automatic check_read();
    int       entry;
    payload_t expected;
    entry = int'(read_idx);
    if (!rst_n || entry >= NUM_ENTRIES || !model_written[entry]) return;
    expected = model_data[entry];
    reads_checked++;
    if (read_perr !== model_flipped[entry]) begin
      fail($sformatf("entry %0d parity error %b, expected %b", entry, read_perr,
                     model_flipped[entry]));
    end else if (read_data !== expected) begin
      fail($sformatf("entry %0d read %h, expected %h", entry, read_data, expected));
    end
    if (read_perr === 1'b1 && model_flipped[entry]) parity_errors_seen++;
  endtask

  // STIMULUS
  // Each port writes its own entry, since dispatch never names one entry twice
  // in a cycle. A bit flip goes through the path the interface notes give for
  // error injection.
  task automatic drive();
    bit taken[NUM_ENTRIES];
    int count;

    foreach (taken[e]) taken[e] = 1'b0;
    write = '0;
    if (!rst_n) begin
      foreach (model_written[e]) model_written[e] = 1'b0;
      read_idx = '0;
      return;
    end

    count = ($urandom % 100 < 60) ? $urandom % (DISPATCH_WIDTH + 1) : 0;
    for (int k = 0; k < count; k++) begin
      int entry = $urandom % NUM_ENTRIES;
      if (taken[entry]) continue;
      taken[entry]        = 1'b1;
      write[k].valid      = 1'b1;
      write[k].idx        = ent_idx_t'(entry);
      write[k].data       = random_payload();
      model_data[entry]   = write[k].data;
      model_written[entry] = 1'b1;
      model_flipped[entry] = 1'b0;
    end

    if ($urandom % 100 < 3) begin
      int entry = $urandom % NUM_ENTRIES;
      int bit_index = $urandom % (PAYLOAD_W + 1);
      if (model_written[entry] && !taken[entry] && !model_flipped[entry]) begin
        u_payload.u_ram.mem[entry][bit_index] = ~u_payload.u_ram.mem[entry][bit_index];
        if (bit_index < PAYLOAD_W) model_data[entry][bit_index] = ~model_data[entry][bit_index];
        model_flipped[entry] = 1'b1;
      end
    end

    read_idx = ent_idx_t'($urandom % NUM_ENTRIES);
  endtask

  // MAIN SEQUENCE
  initial begin
    done               = 1'b0;
    errors             = 0;
    reads_checked      = 0;
    parity_errors_seen = 0;
    write              = '0;
    read_idx           = '0;
    foreach (model_written[e]) model_written[e] = 1'b0;
    foreach (model_flipped[e]) model_flipped[e] = 1'b0;
    void'($urandom(seed * 16 + ENV_ID));

    for (int n = 0; n < num_cycles; n++) begin
      @(negedge clk);
      check_read();
      drive();
    end
    @(negedge clk);
    check_read();
    write = '0;
    $display("payload%0d: %0d reads checked, %0d parity errors read back", NUM_ENTRIES,
             reads_checked, parity_errors_seen);
    if (reads_checked < num_cycles / 4) fail($sformatf("only %0d reads checked", reads_checked));
    if (parity_errors_seen == 0) fail("no parity error was read back");
    done = 1'b1;
  end

endmodule
