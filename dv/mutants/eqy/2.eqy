[gold]
read_verilog -sv -lib -I rtl/common rtl/common/bmcd_ram_1r1w.v
read_verilog -sv -I rtl/common rtl/common/bmcd_clock_gate.v rtl/in/bmcd_in_counter.v rtl/in/bmcd_in_power.v rtl/in/bmcd_in.v
prep -top bmcd_in

[gate]
read_verilog -sv -lib -I rtl/common rtl/common/bmcd_ram_1r1w.v
read_verilog -sv -I rtl/common rtl/common/bmcd_clock_gate.v rtl/in/bmcd_in_counter.v rtl/in/bmcd_in_power.v MUTATED
prep -top bmcd_in

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
