// =============================================================================
// dsc_ckpt_pkg.sv : checkpoint slot records and head arithmetic
// =============================================================================

package dsc_ckpt_pkg;
  import dsc_pkg::*;

  localparam int IntPtrWidth = $clog2(IntPregsPerThr);
  localparam int FpPtrWidth = $clog2(FpPregsPerThr);

  // Stored slot record: bit k of merge is set when a repair at exit k takes
  // the slot's tag into the map entry at index
  typedef struct packed {
    logic [ArchIndexWidth-1:0] index;
    ptag_t                     tag;
    logic [TraceExits-1:0]     merge;
  } slot_store_t;

  // ===========================================================================
  // Head arithmetic
  // ===========================================================================

  function automatic logic [7:0] int_advance(logic [IntPtrWidth-1:0] ptr, logic [4:0] step);
    return 8'(IntPtrWidth'(ptr + IntPtrWidth'(step)));
  endfunction

  function automatic logic [7:0] fp_advance(logic [FpPtrWidth-1:0] ptr, logic [4:0] step);
    logic [FpPtrWidth:0] sum;
    sum = {1'b0, ptr} + (FpPtrWidth + 1)'(step);
    if (sum >= (FpPtrWidth + 1)'(FpPregsPerThr)) begin
      sum = sum - (FpPtrWidth + 1)'(FpPregsPerThr);
    end
    return 8'(sum);
  endfunction

endpackage
