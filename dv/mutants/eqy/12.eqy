[gold]
read_verilog -sv -lib -I rtl/common rtl/common/bmcd_ram_sp.v
read_verilog -sv -I rtl/common -I rtl/post rtl/common/bmcd_clock_gate.v rtl/post/bmcd_post_issue.v
prep -top bmcd_post_issue

[gate]
read_verilog -sv -lib -I rtl/common rtl/common/bmcd_ram_sp.v
read_verilog -sv -I rtl/common -I rtl/post rtl/common/bmcd_clock_gate.v MUTATED
prep -top bmcd_post_issue

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
