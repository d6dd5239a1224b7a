[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I common --top bmcd_soft_out_formal bmcd_clock_gate_pass.sv bmcd_ram_1r1w_free.sv bmcd_ram_sp_free.sv common/bmcd_fifo.v common/bmcd_fifo2.v soft/bmcd_soft_out.v bmcd_soft_out_formal.sv
prep -top bmcd_soft_out_formal
memory_map
setundef -undriven -anyseq

[files]
common ../../rtl/common
soft ../../rtl/soft
bmcd_ram_1r1w_free.sv
bmcd_ram_sp_free.sv
bmcd_soft_out_formal.sv
bmcd_clock_gate_pass.sv
