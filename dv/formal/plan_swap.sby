[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I common --top bmcd_plan_formal bmcd_clock_gate_pass.sv bmcd_ram_1r1w_free.sv plan/bmcd_plan_timebase.v plan/bmcd_plan_issue.v plan/bmcd_plan_enable.v plan/bmcd_plan_check.v plan/bmcd_plan.v bmcd_plan_formal.sv
prep -top bmcd_plan_formal
memory_map
setundef -undriven -anyseq

[files]
common ../../rtl/common
plan ../../rtl/plan
bmcd_ram_1r1w_free.sv
bmcd_plan_formal.sv
bmcd_clock_gate_pass.sv
