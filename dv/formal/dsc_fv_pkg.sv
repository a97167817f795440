// =============================================================================
// dsc_fv_pkg.sv : proof wrapper types
// =============================================================================

package dsc_fv_pkg;
  import dsc_pkg::*;

  // Slots of a trace line in the proofs
  localparam int LineSlots = 3;

  typedef struct packed {
    logic      branch;
    areg_ref_t dst;
  } fv_slot_t;

  // Registers of the reduced configuration
  function automatic logic areg_in_range(areg_ref_t ref_reg);
    return !ref_reg.valid || (ref_reg.areg.fp ? int'(ref_reg.areg.num) < NumFpArchRegs
                                             : int'(ref_reg.areg.num) <= NumIntArchRegs);
  endfunction

endpackage
