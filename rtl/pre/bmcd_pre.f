rtl/vv/bmcd_vv_cordic.v
rtl/vv/bmcd_vv_quarter_table.v
rtl/pre/bmcd_pre_burst.v
rtl/pre/bmcd_pre_front.v
rtl/pre/bmcd_pre_farrow.v
rtl/pre/bmcd_pre_back.v
rtl/pre/bmcd_pre_lane.v
rtl/pre/bmcd_pre.v
