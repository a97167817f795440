[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
plugin -i slang
read_slang -DDSC_SMALL -DFORMAL --top dsc_formal_sched dsc_pkg.sv dsc_clock_gate_formal.sv dsc_sched_port.sv dsc_sched_slot.sv dsc_sched_operand.sv dsc_sched_state.sv dsc_sched_select.sv dsc_sched_bank.sv dsc_sched_formal_chk.sv dsc_formal_start.sv dsc_formal_sched.sv
prep -top dsc_formal_sched

[files]
rtl/pkg/dsc_pkg.sv
dv/formal/dsc_clock_gate_formal.sv
rtl/sched/dsc_sched_port.sv
rtl/sched/dsc_sched_slot.sv
rtl/sched/dsc_sched_operand.sv
rtl/sched/dsc_sched_state.sv
rtl/sched/dsc_sched_select.sv
rtl/sched/dsc_sched_bank.sv
rtl/sched/dsc_sched_formal_chk.sv
dv/formal/dsc_formal_start.sv
dv/formal/dsc_formal_sched.sv
