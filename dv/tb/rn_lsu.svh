// LSU MODEL
class rn_lsu_fill;
  rn_uop uop;
  bit fp_single;
  int ready_cycle;
  int port;
  int offered_since = -1;
endclass

class rn_lsu_response;
  int cycle;
  int port;
  lsu_rsp_t rsp;
endclass

class rn_lsu;
  localparam int NOTICE_WAIT_LIMIT = 4;  // cycles a notice may be refused

  rn_book book;
  rn_knobs knobs[MAX_THREADS];  // each load takes the outcome knobs of its thread
  rn_lsu_response responses[$];
  rn_lsu_fill fills[$];
  rn_lsu_fill notice[2];
  rn_lsu_response fill_data[$];  // fill data, due two cycles after each notice

  lsu_rsp_t [1:0] rsp_drive;
  fill_notice_t [1:0] notice_drive;
  fill_data_t [1:0] data_drive;

  int unsigned hits;
  int unsigned misses;
  int unsigned replays;
  int unsigned fills_taken;
  int unsigned store_addresses;
  int unsigned store_data;
  int unsigned flushed_outcomes;  // due for loads that a flush removed

  function new(rn_book book);
    this.book = book;
    foreach (knobs[i]) knobs[i] = book.knobs;
    reset();
  endfunction

  function void reset();
    responses.delete();
    fills.delete();
    notice[0] = null;
    notice[1] = null;
    fill_data.delete();
    rsp_drive = '0;
    notice_drive = '0;
    data_drive = '0;
  endfunction

  function bit idle();
    return responses.size() == 0 && fills.size() == 0 && notice[0] == null && notice[1] == null
        && fill_data.size() == 0;
  endfunction

  function ld_outcome_e decide(rn_uop uop);
    int unsigned roll = $urandom_range(99);
    rn_knobs thread_knobs = knobs[uop.thread];
    if (uop.instr != null && uop.lsu_requests <= uop.instr.outcomes.size()
        && uop.instr.outcomes[uop.lsu_requests-1] != OUTCOME_KNOBS)
      return ld_outcome_e'(uop.instr.outcomes[uop.lsu_requests-1]);
    if (uop.instr != null && uop.instr.outcome != OUTCOME_KNOBS)
      return ld_outcome_e'(uop.instr.outcome);
    if (roll < thread_knobs.miss_pct) return LD_MISS;
    if (roll < thread_knobs.miss_pct + thread_knobs.replay_pct) return LD_REPLAY;
    return LD_HIT;
  endfunction

  // Load data as the L1 returns it: extended by the request's size and sign,
  // and a single FP load NaN-boxed
  static function xdata_t load_data(rn_uop uop, bit fp_single);
    if (fp_single) return {32'hffff_ffff, uop.result[31:0]};
    return uop.result;
  endfunction

  // REQUESTS AND STORE DATA
  // Requests of a thread in its two flush cycles are suppressed, which the
  // environment checks, so none is answered.
  function void observe(lsu_req_t [1:0] request, std_data_t data, br_mask_t kill, br_mask_t clear,
                        int cycle, bit [MAX_THREADS-1:0] flushing);
    for (int port = 0; port < 2; port++) begin
      lsu_req_t entry = request[port];
      rn_uop uop;
      string where;
      if (!entry.valid || flushing[entry.thread]) continue;
      where = $sformatf(
          "AGU%0d request for thread %0d ROB index %0d", port, entry.thread, entry.rob_idx);
      uop = book.lookup(entry.rob_idx, 1'b0, entry.thread);
      if (uop == null) begin
        book.error({where, ": no such micro-op in flight"});
        continue;
      end
      if (!uop.dispatched || uop.op_class != CLASS_AGU) begin
        book.error({where, ": not a dispatched load or store address, ", uop.describe()});
        continue;
      end
      if ((uop.fields.br_mask & kill) != '0)
        book.error({where, ": sent in the cycle it is killed, ", uop.describe()});
      if (cycle < uop.dispatch_cycle + 5)
        book.error($sformatf("%s: %0d cycles after dispatch", where, cycle - uop.dispatch_cycle));
      // The address is checked on every request, because a request on a
      // cancelled or faulty base is never made.
      if (entry.is_load != uop.is_load() || entry.addr != uop.address || entry.size != uop_mem_size(
              uop.fields.uop
          ))
        book.error($sformatf(
                   "%s: load %0d address %h size %0d, expected %0d %h %0d, %s",
                   where,
                   entry.is_load,
                   entry.addr,
                   entry.size,
                   uop.is_load(),
                   uop.address,
                   uop_mem_size(
                       uop.fields.uop
                   ),
                   uop.describe()
                   ));
      // The clear of this cycle is already applied to the request
      if (entry.br_mask != (uop.fields.br_mask & ~clear))
        book.error($sformatf(
                   "%s: branch mask %h, expected %h",
                   where,
                   entry.br_mask,
                   uop.fields.br_mask & ~clear
                   ));
      uop.lsu_requests++;
      uop.last_lsu_request = cycle;
      uop.lsu_port = port;

      // A store address is expected exactly once, like its store data
      if (!uop.is_load()) begin
        store_addresses++;
        if (uop.lsu_requests > 1) book.error({where, ": second store-address request"});
        continue;
      end

      // Loads
      if (entry.is_unsigned != uop_mem_unsigned(
              uop.fields.uop
          ) || entry.dest_tag != uop.fields.dest_tag)
        book.error($sformatf(
                   "%s: unsigned %0d dest %0d, expected %0d %0d",
                   where,
                   entry.is_unsigned,
                   entry.dest_tag,
                   uop_mem_unsigned(
                       uop.fields.uop
                   ),
                   uop.fields.dest_tag
                   ));
      if (entry.fp_single != (uop.fields.uop == UOP_FLW))
        book.error($sformatf("%s: fp_single %0d, %s", where, entry.fp_single, uop.describe()));
      if (uop.completed || uop.lsu_owned || uop.hit_pending)
        book.error({where, ": the load has already hit, missed or completed"});
      begin
        rn_lsu_response answer = new();
        ld_outcome_e outcome = decide(uop);
        answer.cycle = cycle + 3;
        answer.port = port;
        answer.rsp.valid = 1'b1;
        answer.rsp.outcome = outcome;
        answer.rsp.thread = entry.thread;
        answer.rsp.data = outcome == LD_HIT ? load_data(uop, entry.fp_single) : {$urandom(), $urandom()};
        responses.push_back(answer);
        book.note($sformatf("AGU%0d load %s %s", port, outcome.name(), uop.describe()));
        case (outcome)
          LD_HIT: begin
            hits++;
            uop.hit_pending = 1'b1;
            uop.expected_cycle = cycle + 4;
            uop.expected_channel = CMP_LD0 + port;
          end
          LD_MISS: begin
            rn_lsu_fill fill = new();
            int latency = uop.instr != null && uop.instr.fill_latency >= 4
                        ? uop.instr.fill_latency
                        : $urandom_range(
                knobs[uop.thread].fill_latency_max, knobs[uop.thread].fill_latency_min
            );
            misses++;
            uop.lsu_owned = 1'b1;
            fill.uop = uop;
            fill.fp_single = entry.fp_single;
            fill.ready_cycle = cycle + (latency < 4 ? 4 : latency);
            fill.port = $urandom_range(99) < knobs[uop.thread].fill_other_port_pct ? 1 - port : port;
            if (uop.instr != null && uop.instr.fill_other >= 0)
              fill.port = uop.instr.fill_other != 0 ? 1 - port : port;
            fills.push_back(fill);
          end
          default: replays++;
        endcase
      end
    end

    // Store data
    if (data.valid && !flushing[data.thread]) begin
      string where = $sformatf("store data for thread %0d ROB index %0d", data.thread, data.rob_idx);
      rn_uop uop = book.lookup(data.rob_idx, 1'b1, data.thread);
      if (uop == null) book.error({where, ": no such micro-op in flight"});
      else if (!uop.dispatched || !uop.is_std())
        book.error({where, ": not a dispatched store-data micro-op, ", uop.describe()});
      else begin
        store_data++;
        if ((uop.fields.br_mask & kill) != '0)
          book.error({where, ": sent in the cycle it is killed"});
        if (cycle < uop.dispatch_cycle + 5)
          book.error($sformatf("%s: %0d cycles after dispatch", where, cycle - uop.dispatch_cycle));
        uop.std_count++;
        uop.std_cycle = cycle;
        if (uop.std_count > 1) book.error({where, ": sent twice"});
        if (data.data != uop.result)
          book.error($sformatf("%s: data %h, expected %h", where, data.data, uop.result));
      end
    end
  endfunction

  // FILL HANDSHAKE
  // A notice of a thread in its flush cycles must not be taken. The
  // environment reports it, and the data then follows as usual.
  function void handshake(logic [1:0] fill_ready, br_mask_t kill, int cycle,
                          bit [MAX_THREADS-1:0] flushing);
    for (int port = 0; port < 2; port++) begin
      rn_lsu_fill fill = notice[port];
      if (fill == null) continue;
      if (!fill_ready[port]) begin
        if (cycle - fill.offered_since >= NOTICE_WAIT_LIMIT)
          book.error($sformatf(
                     "LD%0d fill notice for ROB index %0d waits %0d cycles",
                     port,
                     fill.uop.fields.rob_idx,
                     cycle - fill.offered_since + 1
                     ));
        continue;
      end
      fills_taken++;
      book.note(
          $sformatf(
          "LD%0d fill notice taken, data in cycle %0d, %s", port, cycle + 2, fill.uop.describe()));
      begin
        rn_lsu_response data = new();
        data.cycle = cycle + 2;
        data.port = port;
        data.rsp.data = load_data(fill.uop, fill.fp_single);  // extended, as hit data is
        fill_data.push_back(data);
      end
      notice[port] = null;
      fill.uop.fill_taken_cycle = cycle;
      fill.uop.lsu_owned = 1'b0;
      if (!flushing[fill.uop.thread] && (fill.uop.fields.br_mask & kill) == '0) begin
        fill.uop.expected_cycle   = cycle + 3;
        fill.uop.expected_channel = CMP_LD0 + port;
      end
    end
  endfunction

  // Outcomes still due for a flushed thread belong to removed loads. They
  // are given all the same, because the cluster takes outcomes by pipeline
  // position.
  function void flushed(bit [MAX_THREADS-1:0] threads);
    foreach (responses[i]) if (threads[responses[i].rsp.thread]) flushed_outcomes++;
  endfunction

  // Killed and flushed loads are dropped from the next cycle on
  function void purge();
    for (int i = fills.size() - 1; i >= 0; i--) if (fills[i].uop.dead()) fills.delete(i);
    for (int port = 0; port < 2; port++)
    if (notice[port] != null && notice[port].uop.dead()) notice[port] = null;
  endfunction

  // DRIVE
  function void prepare(int next_cycle);
    rsp_drive = '0;
    data_drive = '0;
    notice_drive = '0;
    for (int i = responses.size() - 1; i >= 0; i--)
    if (responses[i].cycle == next_cycle) begin
      rsp_drive[responses[i].port] = responses[i].rsp;
      responses.delete(i);
    end
    for (int i = fill_data.size() - 1; i >= 0; i--)
    if (fill_data[i].cycle == next_cycle) begin
      data_drive[fill_data[i].port].valid = 1'b1;
      data_drive[fill_data[i].port].data  = fill_data[i].rsp.data;
      fill_data.delete(i);
    end
    for (int port = 0; port < 2; port++) begin
      if (notice[port] == null)
        foreach (fills[i])
        if (fills[i].port == port && fills[i].ready_cycle <= next_cycle) begin
          notice[port] = fills[i];
          notice[port].offered_since = next_cycle;
          fills.delete(i);
          break;
        end
      if (notice[port] != null) begin
        notice_drive[port].valid = 1'b1;
        notice_drive[port].dest_tag = notice[port].uop.fields.dest_tag;
        notice_drive[port].rob_idx = notice[port].uop.fields.rob_idx;
        notice_drive[port].br_mask = notice[port].uop.fields.br_mask;
        notice_drive[port].thread = notice[port].uop.fields.thread;
      end
    end
  endfunction
endclass
