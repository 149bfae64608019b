// Redraws the simulator's two-state part of the design from +START_SEED.
module rn_start_state;
  int unsigned seed;

  initial begin
    if ($value$plusargs("START_SEED=%d", seed)) $poppy_redraw(seed);
  end
endmodule
