// Dispatch steering with every DS2 destination tag inside its file.
module rn_dispatch_steer_legal
  import rn_pkg::*;
  import rn_dispatch_pkg::*;
(
    input logic      [DISPATCH_WIDTH-1:0]      ds1_valid,
    input dsp_kind_t [DISPATCH_WIDTH-1:0]      ds1_kind,
    input preg_t     [DISPATCH_WIDTH-1:0][1:0] ds1_src_tag,
    input preg_t     [DISPATCH_WIDTH-1:0]      ds1_dest_tag,
    input part_idx_t [DISPATCH_WIDTH-1:0][1:0] rgs_ds1_part,

    input logic      [DISPATCH_WIDTH-1:0] ds2_valid,
    input preg_t     [DISPATCH_WIDTH-1:0] ds2_dest_tag,
    input part_idx_t [DISPATCH_WIDTH-1:0] ds2_part,

    input logic [     NUM_PARTS-1:0][       ENT_IDX_W:0] part_credit,
    input logic [     NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] reserve_covers,
    input logic [DISPATCH_WIDTH-1:0]                     ds1_live,

    output part_idx_t [DISPATCH_WIDTH-1:0]                                         ds1_part,
    output logic                                                                   ds1_credit_ok,
    output logic      [     NUM_PARTS-1:0][DISPATCH_WIDTH-1:0]                     ds1_live_need,
    output logic      [     NUM_PARTS-1:0][DISPATCH_WIDTH-1:0][DISPATCH_WIDTH-1:0] ds1_rank_sel
);

  // A tag past the end of its file names no register and becomes tag 0
  function automatic preg_t legal(preg_t tag);
    int limit = tag_is_fp(tag) ? NUM_FP_PREGS : NUM_PREGS;
    return (int'(tag_idx(tag)) < limit) ? tag : '0;
  endfunction

  preg_t [DISPATCH_WIDTH-1:0] ds2_dest_legal;

  always_comb begin
    for (int i = 0; i < DISPATCH_WIDTH; i++) ds2_dest_legal[i] = legal(ds2_dest_tag[i]);
  end

  rn_dispatch_steer u_steer (
      .ds1_valid     (ds1_valid),
      .ds1_kind      (ds1_kind),
      .ds1_src_tag   (ds1_src_tag),
      .ds1_dest_tag  (ds1_dest_tag),
      .rgs_ds1_part  (rgs_ds1_part),
      .ds2_valid     (ds2_valid),
      .ds2_dest_tag  (ds2_dest_legal),
      .ds2_part      (ds2_part),
      .part_credit   (part_credit),
      .reserve_covers(reserve_covers),
      .ds1_live      (ds1_live),
      .ds1_part      (ds1_part),
      .ds1_credit_ok (ds1_credit_ok),
      .ds1_live_need (ds1_live_need),
      .ds1_rank_sel  (ds1_rank_sel)
  );

endmodule
