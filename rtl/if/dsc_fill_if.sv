// =============================================================================
// dsc_fill_if.sv : trace install, fill unit to trace cache
// =============================================================================

interface dsc_fill_if;
  import dsc_pkg::*;

  logic                    valid;
  logic                    ready;

  // Taken without a write: the same trace is resident
  logic                    resident;

  // Captured uops held or a build in progress
  logic                    busy;
  logic   [TcSetWidth-1:0] set;
  ttag_t                   tag;
  tline_t                  line;

  modport tfill(
      output busy,
      output valid,
      output set,
      output tag,
      output line,
      input ready,
      input resident
  );

  modport tc(input valid, input set, input tag, input line, output ready, output resident);

  modport mon(
      input busy,
      input valid,
      input ready,
      input resident,
      input set,
      input tag,
      input line
  );
endinterface
