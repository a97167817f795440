// =============================================================================
// dsc_rob_map.sv : architectural maps and tag release
// =============================================================================

module dsc_rob_map
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commit group on the commit port, oldest lane first
    input logic    [CommitWidth-1:0] write,
    input thread_t                   thread,
    input areg_t   [CommitWidth-1:0] dst,
    input ptag_t   [CommitWidth-1:0] tag,

    output map_t [NumThreads-1:0] arch_map,

    // Commit heads of the free lists after this group, where a walk starts
    output heads_t [NumThreads-1:0] commit_head,

    dsc_release_if.rob free_list
);

  // ===========================================================================
  // Reset mapping
  // ===========================================================================

  // Thread t maps x1..x31 and f0..f31 to the first tags of its own share
  function automatic map_t reset_map(int t);
    map_t map;
    for (int i = 0; i < NumArchRegs; i++) begin
      if (i < NumIntArchRegs) begin
        map[i] = '{fp: 1'b0, idx: preg_idx_t'(t * IntPregsPerThr + i)};
      end else begin
        map[i] = '{fp: 1'b1, idx: preg_idx_t'(t * FpPregsPerThr + i - NumIntArchRegs)};
      end
    end
    return map;
  endfunction

  // ===========================================================================
  // Previous tags, with a bypass inside the group
  // ===========================================================================

  map_t [NumThreads-1:0] map_q;
  map_t [NumThreads-1:0] map_d;
  logic [CommitWidth-1:0][ArchIndexWidth-1:0] index;
  ptag_t [CommitWidth-1:0] previous;

  // A later write of the same register in the group releases the tag of the
  // earlier one, which never reached the architectural map.
  always_comb begin
    for (int i = 0; i < CommitWidth; i++) begin
      index[i]    = map_index(dst[i]);
      previous[i] = map_q[thread][index[i]];
      for (int j = 0; j < i; j++) begin
        if (write[j] && index[j] == index[i]) begin
          previous[i] = tag[j];
        end
      end
    end
  end

  always_comb begin
    map_d = map_q;
    for (int i = 0; i < CommitWidth; i++) begin
      if (write[i]) begin
        map_d[thread][index[i]] = tag[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        map_q[t] <= reset_map(t);
      end
    end else begin
      map_q <= map_d;
    end
  end

  // A full flush in the commit cycle loads the map with this group included
  assign arch_map = map_d;

  // ===========================================================================
  // Release, one slot per commit lane
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < CommitWidth; i++) begin
      free_list.int_valid[i] = write[i] && !dst[i].fp;
      free_list.int_tag[i]   = previous[i];
      free_list.fp_valid[i]  = write[i] && dst[i].fp;
      free_list.fp_tag[i]    = previous[i];
    end
  end

  always_comb begin
    logic [2:0] int_count;
    logic [2:0] fp_count;
    int_count = '0;
    fp_count  = '0;
    for (int i = 0; i < CommitWidth; i++) begin
      int_count = int_count + 3'(write[i] && !dst[i].fp);
      fp_count  = fp_count + 3'(write[i] && dst[i].fp);
    end
    free_list.int_commits = int_count;
    free_list.fp_commits  = fp_count;
  end

  assign free_list.valid  = |write;
  assign free_list.thread = thread;

  // ===========================================================================
  // Commit heads
  // ===========================================================================

  // Each list's commit head advances by the group's allocations of its class
  localparam int IntPtrWidth = $clog2(IntPregsPerThr);
  localparam int FpPtrWidth = $clog2(FpPregsPerThr);

  heads_t [NumThreads-1:0] head_q;
  heads_t [NumThreads-1:0] head_d;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      logic [FpPtrWidth:0] fp_sum;
      logic [2:0] int_step;
      logic [2:0] fp_step;
      int_step = (thread == thread_t'(t)) ? free_list.int_commits : '0;
      fp_step = (thread == thread_t'(t)) ? free_list.fp_commits : '0;
      head_d[t].int_ptr = 8'(IntPtrWidth'(head_q[t].int_ptr[IntPtrWidth-1:0]
          + IntPtrWidth'(int_step)));
      fp_sum = {1'b0, head_q[t].fp_ptr[FpPtrWidth-1:0]} + (FpPtrWidth + 1)'(fp_step);
      if (fp_sum >= (FpPtrWidth + 1)'(FpPregsPerThr)) begin
        fp_sum = fp_sum - (FpPtrWidth + 1)'(FpPregsPerThr);
      end
      head_d[t].fp_ptr = 8'(fp_sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      head_q <= head_d;
    end
  end

  assign commit_head = head_d;

endmodule
