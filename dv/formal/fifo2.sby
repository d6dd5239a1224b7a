[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I common --top bmcd_fifo2_formal -G DEPTH=4 common/bmcd_fifo2.v bmcd_fifo2_formal.sv
prep -top bmcd_fifo2_formal
memory_map

[files]
common ../../rtl/common
bmcd_fifo2_formal.sv
