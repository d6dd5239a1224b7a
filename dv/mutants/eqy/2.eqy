[gold]
read_verilog -sv -I rtl/common rtl/common/bmcd_clock_gate.v rtl/common/bmcd_ram_1r1w.v rtl/common/bmcd_ram_rf_tile.v rtl/in/bmcd_in_counter.v rtl/in/bmcd_in_power.v rtl/in/bmcd_in.v
prep -top bmcd_in

[gate]
read_verilog -sv -I rtl/common rtl/common/bmcd_clock_gate.v rtl/common/bmcd_ram_1r1w.v rtl/common/bmcd_ram_rf_tile.v rtl/in/bmcd_in_counter.v rtl/in/bmcd_in_power.v MUTATED
prep -top bmcd_in

[strategy sat]
use sat
depth 5
