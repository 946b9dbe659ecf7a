// Queue model of the slot sequencer, written from the slot timeline and push rules of the Interface note.
package slot_tb_pkg;
  import hps_pkg::*;
  import regs_tb_pkg::*;

  localparam int unsigned DescBits = 512;

  class job_entry;
    int unsigned queue;  // 0 generate, 1 search
    bit [15:0] tag;
    bit [15:0] epoch;
    status_e status;
    bit [7:0] seq;
    bit [2:0] ue;
    bit [DescBits-1:0] desc;
    bit uci;
    bit no_ue;  // PBCH: no UE record read, zero snapshot
    bit fields_invalid;  // PBCH generate checks fail
    bit [UciPayloadIdxW-1:0] entry;
    bit [UciPayloadBits-1:0] payload;
  endclass

  class slot_model;
    regs_model regs;
    bit loaded;
    bit [15:0] slot;
    bit [15:0] epoch_cur;
    bit [15:0] epoch_prev;
    job_entry queued[2][$];
    int unsigned pushes[2];
    int unsigned lates;
    int unsigned overruns_marked;
    int unsigned aborts_marked;
    bit pay_held[UciPayloadEntries];
    int unsigned copy_left;

    function new();
      regs = new();
      reset();
    endfunction

    function void reset();
      regs.reset();
      loaded = 0;
      slot = 0;
      epoch_cur = 0;
      epoch_prev = 0;
      queued[0].delete();
      queued[1].delete();
      pushes[0] = 0;
      pushes[1] = 0;
      lates = 0;
      foreach (pay_held[entry]) pay_held[entry] = 0;
      copy_left = 0;
    endfunction

    function bit pay_free();
      foreach (pay_held[entry]) if (!pay_held[entry]) return 1;
      return 0;
    endfunction

    // Lowest free payload entry, taken by a UCI push
    function int take_entry();
      foreach (pay_held[entry]) begin
        if (!pay_held[entry]) begin
          pay_held[entry] = 1;
          copy_left = UciPayloadWords;
          return entry;
        end
      end
      return -1;
    endfunction

    static function bit earlier(input bit [15:0] a, input bit [15:0] b);
      bit signed [15:0] distance;
      distance = a - b;
      return distance < 0;
    endfunction

    // Tag whose window is open in the current slot
    function bit [15:0] window(input int unsigned queue);
      return slot - 16'(queue);
    endfunction

    function job_entry push(input int unsigned queue, input bit [DescBits-1:0] desc,
                            input bit [15:0] tag, input bit [2:0] ue);
      job_entry job = new();
      job.queue = queue;
      job.tag = tag;
      job.ue = ue;
      job.desc = desc;
      job.seq = 8'(pushes[queue]);
      pushes[queue]++;
      job.status = StOk;
      job.epoch  = epoch_cur;
      if (loaded && earlier(tag, window(queue))) begin
        job.status = StLate;
        lates++;
      end else if (loaded && queue == 1 && tag == window(queue)) begin
        job.epoch = epoch_prev;
      end
      queued[queue].push_back(job);
      return job;
    endfunction

    function void abort(input bit [15:0] target);
      for (int queue = 0; queue < 2; queue++) begin
        foreach (queued[queue][index]) begin
          if (queued[queue][index].tag == target && queued[queue][index].status == StOk) begin
            queued[queue][index].status = StAborted;
            aborts_marked++;
          end
        end
      end
    endfunction

    // Strobe: returns 1 with the new slot when a slot begins
    function bit strobe(output bit [15:0] new_slot);
      if (!loaded && !regs.load_armed) return 0;
      new_slot = regs.load_armed ? regs.load_value : slot + 1;
      regs.load_armed = 0;
      regs.slot_begin(new_slot);
      for (int queue = 0; queue < 2; queue++) begin
        foreach (queued[queue][index]) begin
          job_entry job = queued[queue][index];
          if (earlier(job.tag, new_slot - 16'(queue)) && job.status == StOk) begin
            job.status = StOverrun;
            overruns_marked++;
          end
          if (job.tag == new_slot && job.status == StOk) begin
            job.epoch = regs.epoch;
          end
        end
      end
      epoch_prev = epoch_cur;
      epoch_cur = regs.epoch;
      slot = new_slot;
      loaded = 1;
      return 1;
    endfunction

    // PBCH generate INVALID rules of the Interface note
    static function bit pbch_gen_invalid(input gen_desc_t desc);
      int unsigned lmax_value;
      if (desc.pbch.lmax == LmaxReserved) return 1;
      lmax_value = desc.pbch.lmax == Lmax4 ? 4 : desc.pbch.lmax == Lmax8 ? 8 : 64;
      if (desc.pbch.cell_id > 1007) return 1;
      if (desc.pbch.ssb >= lmax_value) return 1;
      if (desc.pbch.kssb && lmax_value == 64) return 1;
      return 4 * int'(desc.llr_word) + 864 > 8192;
    endfunction

    function bit head_eligible(input int unsigned queue);
      if (queued[queue].size() == 0) return 0;
      return queued[queue][0].status != StOk || (loaded && queued[queue][0].tag == window(queue));
    endfunction
  endclass

endpackage
