// ROB MODEL AND SCOREBOARD
class rn_rob;
  int thread;
  rn_book book;
  rn_rename rename;
  rn_knobs knobs;

  bit flush_driven;  // flush asserted in the cycle being checked
  bit flush_next;
  int flush_at[$];  // directed flush cycles
  int unsigned mcheck_seq;
  bit mcheck_pending;
  int unsigned mcheck_flushes;
  bit corrected_ops;  // single-bit errors are injected, so ops may take the corrected path
  fflags_t accrued = '0;  // FP flags of the retired ops since reset
  int unsigned fp_retired;

  function new(int thread, rn_book book, rn_rename rename, rn_knobs knobs);
    this.thread = thread;
    this.book   = book;
    this.rename = rename;
    this.knobs  = knobs;
  endfunction

  function void reset();
    accrued = '0;
    flush_driven = 1'b0;
    flush_next = 1'b0;
    mcheck_pending = 1'b0;
  endfunction

  static function string channel_name(int channel);
    if (channel < NUM_ALU) return $sformatf("ALU%0d", channel);
    case (channel)
      CMP_MDU:  return "MDU";
      CMP_LD0:  return "LD0";
      CMP_LD1:  return "LD1";
      CMP_STA0: return "STA0";
      CMP_STA1: return "STA1";
      CMP_STD:  return "STD";
      default:  return "FPU";
    endcase
  endfunction

  function bit channel_fits(rn_uop uop, int channel);
    case (uop.op_class)
      CLASS_ALU: return channel < NUM_ALU && (!uop.is_pc_op() || channel < NUM_BR_ALU);
      CLASS_MDU: return channel == CMP_MDU;
      CLASS_STD: return channel == CMP_STD;
      CLASS_FP:  return channel == CMP_FPU;
      default:
      return uop.is_load() ? channel inside {CMP_LD0, CMP_LD1}
                                     : channel inside {CMP_STA0, CMP_STA1};
    endcase
  endfunction

  // Dispatch in d, select no earlier than d + 3, then the class latency
  function int min_latency(rn_uop uop);
    if (uop.op_class == CLASS_FP) return 3 + FP_SLOT_OFS;
    if (uop.op_class == CLASS_MDU || uop.is_load()) return 9;
    return 6;
  endfunction

  // COMPLETIONS
  // The environment hands over only this thread's records.
  function void check_completions(cmp_t [NUM_CMP-1:0] cmp, br_mask_t kill, int cycle);
    for (int channel = 0; channel < NUM_CMP; channel++) begin
      cmp_t  entry = cmp[channel];
      rn_uop uop;
      string where;
      if (!entry.valid) continue;
      book.completions++;
      book.thread_completions[thread]++;
      book.last_progress = cycle;
      where = $sformatf(
          "%s completion of thread %0d ROB index %0d part %0d",
          channel_name(
              channel
          ),
          thread,
          entry.rob_idx,
          entry.part
      );
      uop = book.lookup(entry.rob_idx, entry.part, thread);
      if (uop == null) begin
        book.error(
            {where, ": no such micro-op in flight (never dispatched, killed, flushed or retired)"});
        continue;
      end
      if (!uop.dispatched) begin
        book.error({where, ": its group has not been taken yet"});
        continue;
      end
      if ((uop.fields.br_mask & kill) != '0)
        book.error({where, ": completes in the cycle it is killed, ", uop.describe()});
      if (uop.completed) begin
        book.error($sformatf(
                   "%s: second completion, first in cycle %0d on %s",
                   where,
                   uop.complete_cycle,
                   channel_name(
                       uop.complete_channel
                   )
                   ));
        continue;
      end
      book.note($sformatf("%s: %h %s", where, entry.data, uop.describe()));
      uop.completed = 1'b1;
      uop.complete_cycle = cycle;
      uop.complete_channel = channel;

      if (!channel_fits(uop, channel)) book.error({where, ": wrong channel for ", uop.describe()});
      if (entry.dest_tag != uop.fields.dest_tag)
        book.error($sformatf(
                   "%s: dest_tag %0d, expected %0d", where, entry.dest_tag, uop.fields.dest_tag));

      // Flags. A machine check carries none, and every op but an FP one
      // has none to report. Ops younger than a machine check may have used
      // its value, like their data.
      if (entry.mcheck && entry.fflags !== '0)
        book.error($sformatf("%s: machine check with fflags %b", where, entry.fflags));
      else if (!entry.mcheck && !(mcheck_pending && uop.seq > mcheck_seq) && entry.fflags !== uop.flags)
        book.error($sformatf(
                   "%s: fflags %b, expected %b, %s", where, entry.fflags, uop.flags, uop.describe()));

      // Data
      if (entry.mcheck) begin
        uop.mcheck = 1'b1;
        if (!book.knobs.allow_mcheck)
          book.error({where, ": unexpected machine check, ", uop.describe()});
        if (entry.data != '0)
          book.error($sformatf("%s: machine check with data %h", where, entry.data));
        if (!mcheck_pending || uop.seq < mcheck_seq) mcheck_seq = uop.seq;
        mcheck_pending = 1'b1;
      end else if (!(mcheck_pending && uop.seq > mcheck_seq)) begin
        if (entry.data != uop.result)
          book.error($sformatf(
                     "%s: data %h, expected %h, %s", where, entry.data, uop.result, uop.describe()
                     ));
      end

      // Timing seen at the ports
      if (cycle < uop.dispatch_cycle + min_latency(uop))
        book.error($sformatf(
                   "%s: %0d cycles after dispatch, the minimum is %0d",
                   where,
                   cycle - uop.dispatch_cycle,
                   min_latency(
                       uop
                   )
                   ));
      if (book.knobs.timing_checks && !entry.mcheck) check_timing(uop, channel, cycle, where);

      // A producer completes at least one cycle ahead of its consumer
      foreach (uop.producers[i]) begin
        rn_uop producer = uop.producers[i];
        if (producer != null && !(producer.completed && producer.complete_cycle < cycle))
          book.error($sformatf("%s: completes before its producer %s", where, producer.describe()));
      end
    end
  endfunction

  function void check_timing(rn_uop uop, int channel, int cycle, string where);
    int expected = -1;
    int expected_channel = -1;
    if (uop.is_pc_op()) begin
      // A PC op on the corrected path completes four cycles after its request
      if (uop.pc_requests == 0) book.error({where, ": PC op completes without a PC request"});
      else if (corrected_ops && uop.pc_requests > 1 && cycle == uop.last_pc_request + 4)
        expected = cycle;
      else expected = uop.last_pc_request + 3;
    end else if (uop.is_load()) begin
      expected = uop.expected_cycle;
      expected_channel = uop.expected_channel;
      if (expected < 0) book.error({where, ": load completes without a hit or a fill"});
    end else if (uop.is_sta()) begin
      if (uop.lsu_requests == 0) book.error({where, ": store address completes without a request"});
      else begin
        expected = uop.last_lsu_request + 1;
        expected_channel = CMP_STA0 + uop.lsu_port;
      end
    end else if (uop.is_std()) begin
      if (uop.std_count == 0)
        book.error({where, ": store data completes before its data was sent"});
      else expected = uop.std_cycle + 1;
    end else if (uop.is_fp()) begin
      // A pipelined FP op writes in its slot, one later on the corrected
      // path. A divide ends at the earliest five cycles after its select.
      if (uop.fp_grants == 0) book.error({where, ": FP op completes without a grant"});
      else if (!uop_is_fp_long(uop.fields.uop))
        expected = uop.fp_grant_cycle + (uop.fp_grant_fix ? FP_FIX_SLOT_OFS : FP_SLOT_OFS);
      else if (cycle < uop.fp_grant_cycle + FP_SLOT_OFS)
        book.error($sformatf("%s: divide completes %0d cycles after its grant, the minimum is %0d",
                             where, cycle - uop.fp_grant_cycle, FP_SLOT_OFS));
    end
    if (expected >= 0 && cycle != expected)
      book.error(
          $sformatf(
          "%s: completes in cycle %0d, expected %0d from its port events", where, cycle, expected));
    if (expected_channel >= 0 && channel != expected_channel)
      book.error($sformatf("%s: expected on %s", where, channel_name(expected_channel)));
    if (uop.fields.br_owner && !(uop.resolved && uop.resolve_cycle == cycle))
      book.error({where, ": branch completes without its resolution in the same cycle"});
  endfunction

  // RETIRE
  // The window holds both threads, so this thread's oldest is searched for.
  function void retire(int cycle);
    int count = 0;
    int index = book.first_index(thread);
    while (index >= 0 && count < int'(knobs.retire_width)) begin
      rn_uop uop = book.window[index];
      rn_uop partner = uop.partner;
      if (!uop.dispatched || !uop.completed) break;
      if (partner != null && !(partner.dispatched && partner.completed)) break;
      if (uop.mcheck || (partner != null && partner.mcheck)) begin
        if (!flush_next) mcheck_flushes++;
        flush_next = 1'b1;
        break;
      end
      check_at_retire(uop);
      book.window.delete(index);
      retire_one(uop);
      count++;
      if (partner != null) begin
        if (index >= book.window.size() || book.window[index] != partner)
          book.error({"testbench: store halves are not adjacent, ", uop.describe()});
        else begin
          check_at_retire(partner);
          book.window.delete(index);
          retire_one(partner);
          count++;
        end
      end
      while (index < book.window.size() && book.window[index].thread != thread) index++;
      if (index >= book.window.size()) index = -1;
    end
  endfunction

  function void retire_one(rn_uop uop);
    accrued |= uop.flags;
    if (uop.is_fp()) fp_retired++;
    rename.retire(uop);
    book.retired++;
    book.thread_retired[thread]++;
  endfunction

  function void check_at_retire(rn_uop uop);
    if (uop.fields.br_owner && !uop.resolved)
      book.error({"retires without a resolution: ", uop.describe()});
    if (uop.is_pc_op() && uop.pc_requests == 0)
      book.error({"retires without a PC request: ", uop.describe()});
    if (uop.is_std() && uop.std_count != 1)
      book.error($sformatf("store data sent %0d times: %s", uop.std_count, uop.describe()));
    if (uop.is_sta() && uop.lsu_requests != 1)
      book.error($sformatf("store address requested %0d times: %s", uop.lsu_requests, uop.describe()
                 ));
    if (uop.is_load() && uop.lsu_requests == 0)
      book.error({"load retires without a request: ", uop.describe()});
  endfunction

  // FLUSH
  function void decide_flush(int next_cycle);
    if (knobs.flush_per_10k > 0 && $urandom_range(9999) < knobs.flush_per_10k)
      flush_next = 1'b1;
    foreach (flush_at[i]) if (flush_at[i] == next_cycle) flush_next = 1'b1;
  endfunction

  function void flushed();
    mcheck_pending = 1'b0;
    book.thread_flushes[thread]++;
  endfunction
endclass
