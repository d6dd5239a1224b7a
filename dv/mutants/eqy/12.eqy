[gold]
read_verilog -sv -I rtl/common -I rtl/post rtl/common/bmcd_clock_gate.v rtl/common/bmcd_ram_sp.v rtl/common/bmcd_ram_sp_tile.v rtl/post/bmcd_post_issue.v
hierarchy -top bmcd_post_issue
setattr -mod -set blackbox 1 bmcd_ram_sp
prep -top bmcd_post_issue

[gate]
read_verilog -sv -I rtl/common -I rtl/post rtl/common/bmcd_clock_gate.v rtl/common/bmcd_ram_sp.v rtl/common/bmcd_ram_sp_tile.v MUTATED
hierarchy -top bmcd_post_issue
setattr -mod -set blackbox 1 bmcd_ram_sp
prep -top bmcd_post_issue

[strategy sat]
use sat
depth 5
