// =============================================================================
// dsc_uop_probe.sv : package uop fields exposed for the layout test
// =============================================================================

module dsc_uop_probe
  import dsc_pkg::*;
(
    input  uop_t        uop,
    output logic [31:0] uop_width,
    output logic [31:0] imm_width,
    output pc_t         pc,
    output logic        rvc,
    output logic [ 3:0] fu,
    output op_t         op,
    output logic [ 6:0] src0,
    output logic [ 6:0] src1,
    output logic [ 6:0] src2,
    output logic [ 6:0] dst,
    output logic        imm_upper,
    output logic [19:0] imm_value,
    output logic        pred_taken,
    output logic [51:0] fu_codes,
    output logic [63:0] sys_codes
);

  // widths
  assign uop_width = 32'($bits(uop_t));
  assign imm_width = 32'($bits(uimm_t));

  // fields
  assign pc = uop.pc;
  assign rvc = uop.rvc;
  assign fu = uop.fu;
  assign op = uop.op;
  assign src0 = uop.src[0];
  assign src1 = uop.src[1];
  assign src2 = uop.src[2];
  assign dst = uop.dst;
  assign imm_upper = uop.imm.upper;
  assign imm_value = uop.imm.value;
  assign pred_taken = uop.pred_taken;

  // enumerations, lowest code in the lowest bits
  assign fu_codes = {
    FuAmo, FuSys, FuCsr, FuFdiv, FuFpu, FuStore, FuLoad, FuJalr, FuJal, FuBr, FuDiv, FuMul, FuAlu
  };
  assign sys_codes = {
    OpSysSret, OpSysWfi, OpSysMret, OpSysEbreak, OpSysEcall, OpSysSfenceVma, OpSysFenceI, OpSysFence
  };

endmodule
