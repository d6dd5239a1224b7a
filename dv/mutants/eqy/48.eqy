[gold]
read_verilog -sv -I rtl/common dv/formal/bmcd_clock_gate_pass.sv dv/formal/bmcd_ram_sp_sync.v rtl/pre/bmcd_pre_context.v
prep -top bmcd_pre_context
flatten

[gate]
read_verilog -sv -I rtl/common dv/formal/bmcd_clock_gate_pass.sv dv/formal/bmcd_ram_sp_sync.v MUTATED
prep -top bmcd_pre_context
flatten

# Leave the RAM enable and write flops unmatched, so that one partition holds
# both of them and the words they load. The mutant's write flop differs from
# the original from reset to the sequencer's first clock edge, while the
# enable is still low. The clock gate is read as its pass-through stand-in,
# so that edge comes one cycle after reset here and the gating is left to
# simulation.
[match bmcd_pre_context]
gold-nomatch ram_enable_reg
gate-nomatch ram_enable_reg
gold-nomatch ram_write_reg
gate-nomatch ram_write_reg
gold-nomatch context_ram.enable
gate-nomatch context_ram.enable
gold-nomatch context_ram.write
gate-nomatch context_ram.write

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5
