// FRONT-END MODEL
class rn_frontend;
  localparam int ROB_ENTRIES = 1 << ROB_IDX_W;

  rn_book book;
  pc_rsp_t [NUM_BR_ALU-1:0] response;
  rn_uop resolved_now[$];
  rn_uop doomed[MAX_THREADS][ROB_ENTRIES];  // PC ops in the cluster at the last flush
  int doomed_requests;
  int last_remember[MAX_THREADS] = '{default: -100};

  function new(rn_book book);
    this.book = book;
  endfunction

  function void reset();
    response = '0;
    resolved_now.delete();
    foreach (doomed[thread, i]) doomed[thread][i] = null;
  endfunction

  // The cluster may still ask for the PC of a removed micro-op in the flush
  // cycle and the next, so the flushed PC ops are kept for those answers.
  // A flush in the cycle after another adds to the first one's list.
  function void remember_doomed(int thread, int cycle);
    if (cycle != last_remember[thread] + 1)
      for (int i = 0; i < ROB_ENTRIES; i++) doomed[thread][i] = null;
    foreach (book.window[i]) begin
      rn_uop uop = book.window[i];
      if (uop.thread == thread && uop.dispatched && uop.is_pc_op())
        doomed[thread][uop.fields.rob_idx] = uop;
    end
    last_remember[thread] = cycle;
  endfunction

  function void observe_pc(pc_req_t [NUM_BR_ALU-1:0] request, int cycle,
                           bit [MAX_THREADS-1:0] flushing);
    response = '0;
    for (int port = 0; port < NUM_BR_ALU; port++) begin
      rn_uop uop;
      string where;
      int thread;
      if (!request[port].valid) continue;
      thread = int'(request[port].thread);
      where = $sformatf(
          "ALU%0d PC request for thread %0d ROB index %0d", port, thread, request[port].rob_idx);
      // In the flush cycle and the next a request of the flushed thread can
      // only come from a micro-op that was in the cluster, and it is
      // answered as usual.
      if (flushing[thread]) begin
        uop = doomed[thread][request[port].rob_idx];
        if (uop == null) book.error({where, ": no PC op of that index was in the cluster"});
        else if (cycle < uop.dispatch_cycle + 3)
          book.error($sformatf("%s: %0d cycles after dispatch", where, cycle - uop.dispatch_cycle));
        else begin
          doomed_requests++;
          response[port] = '{pc: uop.pc, pred_next_pc: uop.pred_next_pc};
        end
        continue;
      end
      // A PC request in the cycle its micro-op is killed is answered and
      // allowed. From the next cycle on the micro-op is gone.
      uop = book.lookup(request[port].rob_idx, 1'b0, thread);
      if (uop == null) book.error({where, ": no such micro-op in flight"});
      else if (!uop.dispatched) book.error({where, ": its group has not been taken yet"});
      else if (!uop.is_pc_op()) book.error({where, ": not a PC op, ", uop.describe()});
      else begin
        if (cycle < uop.dispatch_cycle + 3)
          book.error($sformatf("%s: %0d cycles after dispatch", where, cycle - uop.dispatch_cycle));
        uop.pc_requests++;
        uop.last_pc_request = cycle;
        response[port] = '{pc: uop.pc, pred_next_pc: uop.pred_next_pc};
      end
    end
  endfunction

  // Resolutions of a thread in its flush cycles are reported by the
  // environment and skipped here.
  function void check_resolutions(br_resolve_t [NUM_BR_ALU-1:0] resolve, br_mask_t kill,
                                  br_mask_t clear, int cycle, bit [MAX_THREADS-1:0] flushing);
    br_mask_t expected_kill = '0;
    br_mask_t expected_clear = '0;
    resolved_now.delete();
    for (int port = 0; port < NUM_BR_ALU; port++) begin
      br_resolve_t entry = resolve[port];
      rn_uop uop;
      string where;
      if (!entry.valid || flushing[entry.thread]) continue;
      where = $sformatf(
          "ALU%0d resolution of thread %0d ROB index %0d", port, entry.thread, entry.rob_idx);
      uop = book.lookup(entry.rob_idx, 1'b0, entry.thread);
      if (uop == null) begin
        book.error({where, ": no such micro-op in flight"});
        continue;
      end
      if (!uop.dispatched || !uop.fields.br_owner) begin
        book.error({where, ": not a dispatched branch, ", uop.describe()});
        continue;
      end
      if ((uop.fields.br_mask & kill) != '0)
        book.error({where, ": reported although on the wrong path of a branch killed now"});
      if (uop.resolved) begin
        book.error($sformatf("%s: second resolution, first in cycle %0d", where, uop.resolve_cycle
                   ));
        continue;
      end
      uop.resolved = 1'b1;
      uop.resolve_cycle = cycle;
      uop.resolve_port = port;
      resolved_now.push_back(uop);
      book.resolutions[port]++;
      if (entry.br_tag != uop.fields.br_tag)
        book.error($sformatf("%s: tag %0d, expected %0d", where, entry.br_tag, uop.fields.br_tag));
      if (entry.taken != uop.taken || entry.next_pc != uop.next_pc
          || entry.mispredict != uop.mispredict)
        book.error($sformatf(
                   "%s: taken %0d next PC %h mispredict %0d, expected %0d %h %0d, %s",
                   where,
                   entry.taken,
                   entry.next_pc,
                   entry.mispredict,
                   uop.taken,
                   uop.next_pc,
                   uop.mispredict,
                   uop.describe()
                   ));
      if (uop.mispredict) begin
        expected_kill[uop.fields.br_tag] = 1'b1;
        book.mispredicts[port]++;
        book.thread_mispredicts[uop.thread]++;
      end else begin
        expected_clear[uop.fields.br_tag] = 1'b1;
      end
    end
    if (resolved_now.size() == NUM_BR_ALU) book.same_cycle_resolutions++;
    // The masks carry exactly the tags of the resolutions reported in the
    // same cycle, so a wrong-path branch that is not reported adds no bit.
    if (kill != expected_kill)
      book.error($sformatf("kill mask %h, expected %h from the resolutions", kill, expected_kill));
    if (clear != expected_clear)
      book.error($sformatf("clear mask %h, expected %h from the resolutions", clear, expected_clear
                 ));
    if (kill != '0) book.kills++;
    if (clear != '0) book.clears++;
  endfunction

  // A resolution and its completion share a cycle and a port
  function void check_resolved_completed(int cycle);
    foreach (resolved_now[i]) begin
      rn_uop uop = resolved_now[i];
      if (!(uop.completed && uop.complete_cycle == cycle && uop.complete_channel == uop.resolve_port))
        book.error($sformatf(
                   "resolution on ALU%0d without a completion on that channel: %s",
                   uop.resolve_port,
                   uop.describe()
                   ));
    end
  endfunction
endclass
