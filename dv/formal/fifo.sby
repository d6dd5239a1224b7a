[tasks]
depth3
depth4

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
depth3: read_slang -I common --top bmcd_fifo_formal -G DEPTH=3 common/bmcd_fifo.v bmcd_fifo_formal.sv
depth4: read_slang -I common --top bmcd_fifo_formal -G DEPTH=4 common/bmcd_fifo.v bmcd_fifo_formal.sv
prep -top bmcd_fifo_formal
memory_map

[files]
common ../../rtl/common
bmcd_fifo_formal.sv
