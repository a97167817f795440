// =============================================================================
// rename_model.sv : serial rename reference for the rename testbench
// =============================================================================

package rename_model_pkg;
  import dsc_pkg::*;

  localparam int ClassInt = 0;
  localparam int ClassFp = 1;
  localparam int InFlightLimit = 200;

  // ===========================================================================
  // Records
  // ===========================================================================

  // Renamed uop waiting for resolution and commit
  typedef struct {
    bit    has_dst;
    int    cls;
    int    index;
    ptag_t tag;
    ptag_t prev;
    bit    needs_resolve;
    bit    resolved;
    int    resolve_cycle;
    int    ckpt_record;
    int    ready_cycle;
    int    uid;
    bit    seen;
    ckpt_ref_t seen_ckpt;
  } inflight_uop_t;

  // Checkpoint as the model sees it, id bound once the design shows it. A
  // record is open until its line or group has passed R1, and a freed one can
  // be taken again from its usable cycle
  typedef struct {
    bit live;
    bit open;
    int thread;
    int id;
    int pending;
    int first_uid;
    int usable_cycle;
  } ckpt_record_t;

  // Expected lane of a renamed bundle
  typedef struct {
    ren_uop_t want;
    bit       check_ckpt;
    int       ckpt_record;
    bit       check_exit;
    int       line_start;
    int       uid;
  } expect_lane_t;

  // ===========================================================================
  // Serial model
  // ===========================================================================

  class rename_model;
    ptag_t spec_map[NumThreads][NumArchRegs];
    ptag_t arch_map[NumThreads][NumArchRegs];
    ptag_t free_list[NumThreads][2][$];
    ptag_t allocated[NumThreads][2][$];
    inflight_uop_t window[NumThreads][$];
    ckpt_record_t records[int];
    int next_record;

    function new();
      reset();
    endfunction

    static function int share(int cls);
      return cls == ClassFp ? FpPregsPerThr : IntPregsPerThr;
    endfunction

    static function int tag_base(int thread, int cls);
      return thread * share(cls);
    endfunction

    // ===========================================================================
    // Reset contents
    // ===========================================================================

    function void reset();
      for (int t = 0; t < NumThreads; t++) begin
        for (int i = 0; i < 31; i++) begin
          spec_map[t][i] = '{fp: 1'b0, idx: preg_idx_t'(tag_base(t, ClassInt) + i)};
        end
        for (int i = 0; i < 32; i++) begin
          spec_map[t][31+i] = '{fp: 1'b1, idx: preg_idx_t'(tag_base(t, ClassFp) + i)};
        end
        arch_map[t] = spec_map[t];
        for (int c = 0; c < 2; c++) begin
          free_list[t][c].delete();
          allocated[t][c].delete();
          for (int i = (c == ClassFp ? 32 : 31); i < share(c); i++) begin
            free_list[t][c].push_back('{fp: c[0], idx: preg_idx_t'(tag_base(t, c) + i)});
          end
        end
        window[t].delete();
      end
      records.delete();
      next_record = 0;
    endfunction

    function int free_count(int thread, int cls);
      return free_list[thread][cls].size();
    endfunction

    function int live_ckpts(int thread);
      int n = 0;
      foreach (records[r]) if (records[r].live && records[r].thread == thread) n++;
      return n;
    endfunction

    // Checkpoints a capture in this cycle finds taken
    function int held_ckpts(int thread, int cycle);
      int n = 0;
      foreach (records[r]) begin
        if (records[r].thread == thread && (records[r].live || records[r].usable_cycle > cycle)) n++;
      end
      return n;
    endfunction

    // Freed one cycle after the event, taken again from the cycle after that
    function void free_record(int r, int cycle);
      records[r].live = 1'b0;
      records[r].usable_cycle = cycle + 2;
    endfunction

    // The line or group has passed R1
    function void close_record(int r, int cycle);
      if (!records.exists(r) || !records[r].live) return;
      records[r].open = 1'b0;
      if (records[r].pending == 0) free_record(r, cycle);
    endfunction

    // ===========================================================================
    // Serial rename of one uop
    // ===========================================================================

    function void rename_uop(input int thread, input uop_t uop, output ptag_ref_t [NumSrcs-1:0] src,
                             output ptag_ref_t dst, output ptag_t prev);
      int cls;
      int index;
      for (int s = 0; s < NumSrcs; s++) begin
        src[s] = '0;
        if (is_renamed(uop.src[s])) begin
          src[s].valid = 1'b1;
          src[s].tag   = spec_map[thread][map_index(uop.src[s].areg)];
        end
      end
      dst  = '0;
      prev = '0;
      if (is_renamed(uop.dst)) begin
        cls   = uop.dst.areg.fp ? ClassFp : ClassInt;
        index = map_index(uop.dst.areg);
        if (free_list[thread][cls].size() == 0) begin
          $error("model: rename of thread %0d with an empty free list", thread);
          return;
        end
        dst.valid = 1'b1;
        dst.tag   = free_list[thread][cls].pop_front();
        allocated[thread][cls].push_back(dst.tag);
        prev = spec_map[thread][index];
        spec_map[thread][index] = dst.tag;
      end
    endfunction

    function int new_record(int thread, int pending, int first_uid);
      int r = next_record++;
      records[r] = '{live: 1'b1, open: 1'b1, thread: thread, id: -1, pending: pending, first_uid: first_uid,
                     usable_cycle: 0};
      return r;
    endfunction

    // The design names the id; it must not be held by another live checkpoint
    function string bind_record(int r, int id);
      if (!records.exists(r)) return "";
      if (records[r].id >= 0) begin
        if (records[r].id != id) return $sformatf("ckpt id %0d, expected %0d", id, records[r].id);
        return "";
      end
      foreach (records[o]) begin
        if (o != r && records[o].live && records[o].thread == records[r].thread &&
            records[o].id == id) begin
          return $sformatf("ckpt id %0d is still held by an older checkpoint", id);
        end
      end
      records[r].id = id;
      return "";
    endfunction

    // ===========================================================================
    // Resolution, commit and flush
    // ===========================================================================

    function void resolve(int thread, int position, int cycle);
      int r = window[thread][position].ckpt_record;
      window[thread][position].resolved = 1'b1;
      window[thread][position].resolve_cycle = cycle;
      if (r >= 0 && records.exists(r) && records[r].live) begin
        records[r].pending--;
        if (records[r].pending == 0 && !records[r].open) free_record(r, cycle);
      end
    endfunction

    // Map and heads as serial rename leaves them after the uop at a window
    // position: younger uops are squashed and their tags go back to the heads
    function void squash_after(int thread, int position, int cycle);
      int branch_uid = window[thread][position].uid;
      while (window[thread].size() > position + 1) begin
        inflight_uop_t u = window[thread].pop_back();
        ptag_t tag;
        if (!u.has_dst) continue;
        tag = allocated[thread][u.cls].pop_back();
        if (tag != u.tag) $error("model: squash of thread %0d returns %0h, uop holds %0h", thread, tag, u.tag);
        free_list[thread][u.cls].push_front(tag);
      end
      spec_map[thread] = arch_map[thread];
      for (int i = 0; i < window[thread].size(); i++)
        if (window[thread][i].has_dst) spec_map[thread][window[thread][i].index] = window[thread][i].tag;

      // Younger checkpoints are freed, the rest keep their unresolved branches
      foreach (records[r]) begin
        if (records[r].thread != thread || !records[r].live) continue;
        if (records[r].first_uid > branch_uid) begin
          free_record(r, cycle);
          continue;
        end
        records[r].pending = 0;
        records[r].open = 1'b0;
        for (int i = 0; i < window[thread].size(); i++) begin
          if (window[thread][i].ckpt_record == r && window[thread][i].needs_resolve && !window[thread][i].resolved)
            records[r].pending++;
        end

        // A checkpoint left with no unresolved exit loses its bits in cycle 1
        // and is freed a cycle later than the younger ones
        if (records[r].pending == 0) free_record(r, cycle + 1);
      end
    endfunction

    function void commit_oldest(int thread, output bit has_dst, output int cls, output ptag_t prev);
      inflight_uop_t u = window[thread].pop_front();
      ptag_t head_tag;
      has_dst = u.has_dst;
      cls = u.cls;
      prev = u.prev;
      if (!u.has_dst) return;
      if (arch_map[thread][u.index] != u.prev) begin
        $error("model: commit of thread %0d releases %0h but the architectural map holds %0h",
               thread, u.prev, arch_map[thread][u.index]);
      end
      head_tag = allocated[thread][u.cls].pop_front();
      if (head_tag != u.tag) begin
        $error("model: commit of thread %0d advances over %0h, uop holds %0h", thread, head_tag,
               u.tag);
      end
      arch_map[thread][u.index] = u.tag;
    endfunction

    function void release_tag(int thread, int cls, ptag_t tag);
      free_list[thread][cls].push_back(tag);
    endfunction

    // Allocation head back to the commit head, map from the architectural map
    function void full_flush(int thread, int cycle);
      for (int c = 0; c < 2; c++) begin
        while (allocated[thread][c].size() > 0) begin
          free_list[thread][c].push_front(allocated[thread][c].pop_back());
        end
      end
      spec_map[thread] = arch_map[thread];
      window[thread].delete();
      foreach (records[r]) begin
        if (records[r].thread == thread && records[r].live) begin
          records[r].live = 1'b0;
          records[r].usable_cycle = cycle + 1;
        end
      end
    endfunction

    // ===========================================================================
    // Partition: free, mapped and awaiting release cover the share once
    // ===========================================================================

    function int check_partition(int thread);
      int owner[int];
      int errors = 0;
      int key;
      for (int i = 0; i < NumArchRegs; i++) begin
        key = tag_index(spec_map[thread][i]);
        if (owner.exists(key)) errors++;
        owner[key] = 1;
      end
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < free_list[thread][c].size(); i++) begin
          key = tag_index(free_list[thread][c][i]);
          if (owner.exists(key)) errors++;
          owner[key] = 2;
        end
      end
      for (int i = 0; i < window[thread].size(); i++) begin
        if (window[thread][i].has_dst) begin
          key = tag_index(window[thread][i].prev);
          if (owner.exists(key)) errors++;
          owner[key] = 3;
        end
      end
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < share(c); i++) begin
          key = tag_index('{fp: c[0], idx: preg_idx_t'(tag_base(thread, c) + i)});
          if (!owner.exists(key)) errors++;
        end
      end
      if (owner.size() != IntPregsPerThr + FpPregsPerThr) errors++;
      return errors;
    endfunction

    // Where a tag stands in the model, for failure reports
    function string locate(int thread, ptag_t tag);
      for (int i = 0; i < NumArchRegs; i++) if (spec_map[thread][i] == tag) return "mapped";
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < free_list[thread][c].size(); i++) begin
          if (free_list[thread][c][i] == tag) return $sformatf("free at position %0d", i);
        end
      end
      for (int i = 0; i < window[thread].size(); i++) begin
        if (window[thread][i].has_dst && window[thread][i].prev == tag) return "awaiting release";
      end
      return "outside the thread's share";
    endfunction
  endclass

endpackage
