+incdir+dv/model/mon
+incdir+dv/unit/tmon
+incdir+dv/top
rtl/common/bmcd_clock_gate.v
rtl/common/bmcd_fifo2.v
rtl/common/bmcd_counter.v
rtl/common/bmcd_cordic.v
rtl/tmon/bmcd_tmon_context.v
rtl/tmon/bmcd_tmon_correlator.v
rtl/tmon/bmcd_tmon_result.v
rtl/tmon/bmcd_tmon_job.v
rtl/tmon/bmcd_tmon.v
dv/checkers/bmcd_tmon_checker.sv
dv/model/mon/bmcd_mon_pkg.sv
dv/unit/tmon/bmcd_tmon_tb_if.sv
dv/unit/tmon/bmcd_tmon_tb_pkg.sv
dv/unit/tmon/tb_bmcd_tmon.sv
