// Parallel steering of the DS1 group to partitions, and its credit check.
module rn_dispatch_steer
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

  localparam int Width = DISPATCH_WIDTH;
  localparam int CountW = $clog2(DISPATCH_WIDTH + 1);
  localparam int CreditW = ENT_IDX_W + 1;
  localparam int AffinityMargin = 2;

  typedef logic [CreditW-1:0] credit_t;
  typedef logic [CountW-1:0] count_t;

  // OP CLASSES
  logic [Width-1:0] op_general;  // ALU op that may go to any ALU partition
  logic [Width-1:0] op_branch;  // PC op, ALU0 and ALU1 only
  logic [Width-1:0] op_agu;
  logic [Width-1:0] op_mdu;
  logic [Width-1:0] op_std;
  logic [Width-1:0] op_fp;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      op_branch[i]  = ds1_valid[i] && ds1_kind[i].pc;
      op_general[i] = ds1_valid[i] && ds1_kind[i].alu && !ds1_kind[i].pc;
      op_agu[i]     = ds1_valid[i] && ds1_kind[i].agu;
      op_mdu[i]     = ds1_valid[i] && ds1_kind[i].mdu;
      op_std[i]     = ds1_valid[i] && ds1_kind[i].std;
      op_fp[i]      = ds1_valid[i] && ds1_kind[i].fp;
    end
  end

  // ALU RANKING
  // The lightest partition has the most credit. Ties go to the lower index. A
  // partition is near the lightest when it is within the margin of every other,
  // which compares the pairs in parallel with the ranking instead of after it.
  logic      [NUM_ALU-1:0][NUM_ALU-1:0] alu_beats;
  logic      [NUM_ALU-1:0][NUM_ALU-1:0] alu_within;
  count_t    [NUM_ALU-1:0]              alu_rank;
  part_idx_t [NUM_ALU-1:0]              alu_ranked;
  logic      [NUM_ALU-1:0]              alu_near;

  always_comb begin
    for (int a = 0; a < NUM_ALU; a++) begin
      for (int b = 0; b < NUM_ALU; b++) begin
        alu_beats[a][b] = (a != b) && ((part_credit[a] > part_credit[b])
                                       || ((part_credit[a] == part_credit[b]) && (a < b)));
        alu_within[a][b] = ({1'b0, part_credit[a]} + (CreditW + 1)'(AffinityMargin))
                           >= {1'b0, part_credit[b]};
      end
    end

    for (int a = 0; a < NUM_ALU; a++) begin
      alu_rank[a] = '0;
      for (int b = 0; b < NUM_ALU; b++) begin
        alu_rank[a] = alu_rank[a] + count_t'(alu_beats[b][a]);
      end
    end

    for (int r = 0; r < NUM_ALU; r++) begin
      alu_ranked[r] = '0;
    end
    for (int a = 0; a < NUM_ALU; a++) begin
      for (int r = 0; r < NUM_ALU; r++) begin
        if (alu_rank[a] == count_t'(r)) begin
          alu_ranked[r] = alu_ranked[r] | part_idx_t'(a);
        end
      end
      alu_near[a] = &alu_within[a];
    end
  end

  // BRANCH AND AGU PAIRS
  logic                  branch_second_first;
  logic [NUM_BR_ALU-1:0] branch_near;
  logic                  agu_second_first;

  always_comb begin
    branch_second_first = part_credit[1] > part_credit[0];
    for (int a = 0; a < NUM_BR_ALU; a++) begin
      branch_near[a] = 1'b1;
      for (int b = 0; b < NUM_BR_ALU; b++) begin
        branch_near[a] = branch_near[a] && alu_within[a][b];
      end
    end
    agu_second_first = part_credit[PART_AGU1] > part_credit[PART_AGU0];
  end

  // PRODUCER AFFINITY
  // A producer in the same group is followed without the occupancy test, so
  // that the affinity bits never wait on another op's steering.
  logic      [Width-1:0][1:0][Width-1:0] src_writer;  // youngest older writer, one-hot
  logic      [Width-1:0][1:0]            src_follow;
  logic      [Width-1:0][1:0]            src_outside;
  part_idx_t [Width-1:0][1:0]            src_outside_part;
  logic      [Width-1:0]                 op_affinity;
  logic      [Width-1:0]                 op_use_src2;

  always_comb begin
    for (int j = 0; j < Width; j++) begin
      for (int s = 0; s < 2; s++) begin
        logic      in_group;
        logic      writer_alu;
        logic      writer_branch;
        logic      in_ds2;
        part_idx_t producer;

        src_writer[j][s] = '0;
        in_group = 1'b0;
        writer_alu = 1'b0;
        writer_branch = 1'b0;
        for (int i = 0; i < j; i++) begin
          if (ds1_valid[i] && (ds1_dest_tag[i] != '0) && (ds1_dest_tag[i] == ds1_src_tag[j][s]))
          begin
            src_writer[j][s] = Width'(1) << i;
            in_group = 1'b1;
            writer_alu = op_general[i] || op_branch[i];
            writer_branch = op_branch[i];
          end
        end

        in_ds2   = 1'b0;
        producer = rgs_ds1_part[j][s];
        for (int i = 0; i < Width; i++) begin
          if (ds2_valid[i] && (ds2_dest_tag[i] != '0) && (ds2_dest_tag[i] == ds1_src_tag[j][s])
              && !in_ds2) begin
            in_ds2   = 1'b1;
            producer = ds2_part[i];
          end
        end
        src_outside_part[j][s] = producer;

        src_follow[j][s] = in_group && writer_alu && (!op_branch[j] || writer_branch);
        src_outside[j][s] = !in_group && (ds1_src_tag[j][s] != '0);
        if (op_branch[j]) begin
          src_outside[j][s] = src_outside[j][s] && (producer < part_idx_t'(NUM_BR_ALU))
                              && branch_near[producer[0]];
        end else begin
          src_outside[j][s] = src_outside[j][s] && (producer < part_idx_t'(NUM_ALU))
                              && alu_near[producer[$clog2(NUM_ALU)-1:0]];
        end
      end

      op_use_src2[j] = !(src_follow[j][0] || src_outside[j][0]);
      op_affinity[j] = (op_general[j] || op_branch[j])
                       && (src_follow[j][0] || src_outside[j][0]
                           || src_follow[j][1] || src_outside[j][1]);
    end
  end

  // POSITIONS IN THE GROUP
  count_t [Width-1:0] general_pos;
  count_t [Width-1:0] branch_pos;
  count_t [Width-1:0] agu_pos;

  always_comb begin
    for (int j = 0; j < Width; j++) begin
      general_pos[j] = '0;
      branch_pos[j]  = '0;
      agu_pos[j]     = '0;
      for (int i = 0; i < j; i++) begin
        general_pos[j] = general_pos[j] + count_t'(op_general[i] && !op_affinity[i]);
        branch_pos[j]  = branch_pos[j] + count_t'(op_branch[i] && !op_affinity[i]);
        agu_pos[j]     = agu_pos[j] + count_t'(op_agu[i]);
      end
    end
  end

  // STEERING
  // An op that follows a writer in the group takes the partition of the first op
  // up its chain of writers that does not follow. The chains are resolved by
  // doubling, three steps for six ops, beside the rotation instead of after it.
  logic      [Width-1:0][Width-1:0] follow_link;  // one-hot writer, or the op itself
  logic      [Width-1:0][Width-1:0] follow_root;
  part_idx_t [Width-1:0]            own_part;
  part_idx_t [Width-1:0]            steer_part;

  always_comb begin
    for (int j = 0; j < Width; j++) begin
      int src;
      src = op_use_src2[j] ? 1 : 0;
      if (op_affinity[j] && src_follow[j][src]) begin
        follow_link[j] = src_writer[j][src];
      end else begin
        follow_link[j] = Width'(1) << j;
      end
    end

    follow_root = follow_link;
    for (int step = 0; step < $clog2(Width); step++) begin
      logic [Width-1:0][Width-1:0] next_root;
      for (int j = 0; j < Width; j++) begin
        next_root[j] = '0;
        for (int i = 0; i < Width; i++) begin
          if (follow_root[j][i]) begin
            next_root[j] = next_root[j] | follow_root[i];
          end
        end
      end
      follow_root = next_root;
    end
  end

  always_comb begin
    for (int j = 0; j < Width; j++) begin
      part_idx_t rotation;
      int        src;

      rotation = '0;
      if (op_branch[j]) begin
        rotation = part_idx_t'({branch_pos[j][0] ^ branch_second_first});
      end else begin
        for (int v = 0; v < Width; v++) begin
          if (general_pos[j] == count_t'(v)) begin
            rotation = alu_ranked[v%NUM_ALU];
          end
        end
      end

      src = op_use_src2[j] ? 1 : 0;
      if (op_affinity[j]) begin
        own_part[j] = src_outside_part[j][src];
      end else if (op_general[j] || op_branch[j]) begin
        own_part[j] = rotation;
      end else if (op_agu[j]) begin
        own_part[j] = (agu_pos[j][0] ^ agu_second_first) ? part_idx_t'(PART_AGU1)
                                                         : part_idx_t'(PART_AGU0);
      end else if (op_mdu[j]) begin
        own_part[j] = part_idx_t'(PART_MDU);
      end else if (op_std[j]) begin
        own_part[j] = part_idx_t'(PART_STD);
      end else if (op_fp[j]) begin
        own_part[j] = part_idx_t'(PART_FP);
      end else begin
        own_part[j] = '0;
      end
    end

    for (int j = 0; j < Width; j++) begin
      steer_part[j] = '0;
      for (int i = 0; i < Width; i++) begin
        if (follow_root[j][i]) begin
          steer_part[j] = steer_part[j] | own_part[i];
        end
      end
    end
  end

  assign ds1_part = steer_part;

  // CREDIT CHECK
  // The need of each partition is counted as a thermometer code (bit n set when
  // more than n ops go there) by a tree of two-gate adds, and tested against
  // credit and reserve thresholds that are ready long before the steering.
  typedef logic [Width-1:0] therm_t;

  function automatic therm_t therm_add(therm_t left, therm_t right);
    therm_t sum;
    for (int n = 0; n < Width; n++) begin
      sum[n] = left[n] | right[n];
      for (int i = 0; i < n; i++) begin
        sum[n] = sum[n] | (left[i] & right[n-1-i]);
      end
    end
    return sum;
  endfunction

  logic [NUM_PARTS-1:0][Width-1:0] credit_covers;  // bit n: credit of more than n

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int n = 0; n < Width; n++) begin
        credit_covers[p][n] = part_credit[p] > credit_t'(n);
      end
    end
  end

  always_comb begin
    ds1_credit_ok = 1'b1;
    for (int p = 0; p < NUM_PARTS; p++) begin
      therm_t [Width-1:0] one;
      therm_t [2:0] pair;
      therm_t need;
      for (int j = 0; j < Width; j++) begin
        one[j] = therm_t'(ds1_valid[j] && (steer_part[j] == part_idx_t'(p)));
      end
      for (int m = 0; m < 3; m++) begin
        pair[m] = therm_add(one[2*m], one[2*m+1]);
      end
      need = therm_add(therm_add(pair[0], pair[1]), pair[2]);
      if ((need & ~(credit_covers[p] & reserve_covers[p])) != '0) begin
        ds1_credit_ok = 1'b0;
      end
    end
  end

  // LIVE COUNTS AND RANKS
  // The ops of each partition that survive the kill and flush of this cycle
  // are counted in the same code as the need, and so are the older ones of
  // each op, whose count is its rank among the writes of its partition.
  function automatic therm_t therm_sum(therm_t [Width-1:0] one, int count);
    therm_t [Width-1:0] level;
    int                 size;
    for (int j = 0; j < Width; j++) level[j] = (j < count) ? one[j] : '0;
    size = Width;
    for (int step = 0; step < $clog2(Width); step++) begin
      for (int m = 0; m < size / 2; m++) level[m] = therm_add(level[2*m], level[2*m+1]);
      if (size % 2 == 1) level[size/2] = level[size-1];
      size = (size + 1) / 2;
    end
    return level[0];
  endfunction

  logic [NUM_PARTS-1:0][Width-1:0] ds1_part_live;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      therm_t [Width-1:0] one;
      for (int j = 0; j < Width; j++) begin
        ds1_part_live[p][j] = ds1_live[j] && (steer_part[j] == part_idx_t'(p));
        one[j] = therm_t'(ds1_part_live[p][j]);
      end
      ds1_live_need[p] = therm_sum(one, Width);
      for (int j = 0; j < Width; j++) begin
        therm_t older;
        older = therm_sum(one, j);
        for (int k = 0; k < Width; k++) begin
          ds1_rank_sel[p][j][k] = ds1_part_live[p][j] && ((k == 0) || older[k-1]) && !older[k];
        end
      end
    end
  end

endmodule
