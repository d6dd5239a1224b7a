[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I common --top bmcd_tmon_formal bmcd_clock_gate_pass.sv common/bmcd_fifo2.v common/bmcd_counter.v common/bmcd_cordic.v tmon/bmcd_tmon_context.v tmon/bmcd_tmon_correlator.v tmon/bmcd_tmon_result.v tmon/bmcd_tmon_job.v tmon/bmcd_tmon.v bmcd_tmon_formal.sv
prep -top bmcd_tmon_formal
memory_map

[files]
common ../../rtl/common
tmon ../../rtl/tmon
bmcd_tmon_formal.sv
bmcd_clock_gate_pass.sv
