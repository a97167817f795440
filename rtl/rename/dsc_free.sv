// =============================================================================
// dsc_free.sv : per-thread integer and FP free lists
// =============================================================================

module dsc_free
  import dsc_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          dsc_alloc_if.free   alloc,
          dsc_release_if.free releases,
          dsc_head_if.free    heads,
          dsc_flush_if.unit   flush,
          dsc_avail_if.free   avail
);

  localparam int IntMappedAtReset = NumIntArchRegs;
  localparam int FpMappedAtReset = NumFpArchRegs;
  localparam int IntPtrWidth = $clog2(IntPregsPerThr);
  localparam int FpPtrWidth = $clog2(FpPregsPerThr);

  // ===========================================================================
  // Released tag indices
  // ===========================================================================

  preg_idx_t [CommitWidth-1:0] int_push_tag;
  preg_idx_t [CommitWidth-1:0] fp_push_tag;

  for (genvar k = 0; k < CommitWidth; k++) begin : g_push
    assign int_push_tag[k] = releases.int_tag[k].idx;
    assign fp_push_tag[k]  = releases.fp_tag[k].idx;
  end

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    logic                   pop;
    logic                   push;
    logic                   full_flush;
    logic [IntPtrWidth-1:0] int_alloc_ptr;
    logic [ FpPtrWidth-1:0] fp_alloc_ptr;

    assign pop                   = alloc.pop && (alloc.thread == thread_t'(t));
    assign push                  = releases.valid && (releases.thread == thread_t'(t));
    assign full_flush            = flush.valid[t] && flush.all[t];

    assign heads.head[t].int_ptr = 8'(int_alloc_ptr);
    assign heads.head[t].fp_ptr  = 8'(fp_alloc_ptr);

    // =========================================================================
    // Integer list
    // =========================================================================

    dsc_free_list #(
        .DEPTH     (IntPregsPerThr),
        .RESET_FREE(IntPregsPerThr - IntMappedAtReset),
        .TAG_BASE  (t * IntPregsPerThr),
        .FP        (1'b0)
    ) u_int (
        .clk         (clk),
        .rst_n       (rst_n),
        .pop_count   (pop ? alloc.int_count : 3'd0),
        .head_tag    (alloc.int_tag[t]),
        .push        (push),
        .push_valid  (releases.int_valid),
        .push_tag    (int_push_tag),
        .commit_count(push ? releases.int_commits : 3'd0),
        .flush       (full_flush),
        .restore     (heads.restore[t]),
        .restore_ptr (heads.restore_head[t].int_ptr[IntPtrWidth-1:0]),
        .repair_ptr  (heads.repair_head[t].int_ptr[IntPtrWidth-1:0]),
        .alloc_ptr   (int_alloc_ptr),
        .free_count  (avail.int_free[t]),
        .repair_free (avail.int_free_repair[t])
    );

    // =========================================================================
    // FP list
    // =========================================================================

    dsc_free_list #(
        .DEPTH     (FpPregsPerThr),
        .RESET_FREE(FpPregsPerThr - FpMappedAtReset),
        .TAG_BASE  (t * FpPregsPerThr),
        .FP        (1'b1)
    ) u_fp (
        .clk         (clk),
        .rst_n       (rst_n),
        .pop_count   (pop ? alloc.fp_count : 3'd0),
        .head_tag    (alloc.fp_tag[t]),
        .push        (push),
        .push_valid  (releases.fp_valid),
        .push_tag    (fp_push_tag),
        .commit_count(push ? releases.fp_commits : 3'd0),
        .flush       (full_flush),
        .restore     (heads.restore[t]),
        .restore_ptr (heads.restore_head[t].fp_ptr[FpPtrWidth-1:0]),
        .repair_ptr  (heads.repair_head[t].fp_ptr[FpPtrWidth-1:0]),
        .alloc_ptr   (fp_alloc_ptr),
        .free_count  (avail.fp_free[t]),
        .repair_free (avail.fp_free_repair[t])
    );
  end

endmodule
