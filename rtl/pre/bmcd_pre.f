rtl/common/bmcd_cordic.v
rtl/common/bmcd_quarter_table.v
rtl/common/bmcd_polar_rebuild.v
rtl/common/bmcd_decision_rotate.v
rtl/common/bmcd_esn0_code.v
rtl/pre/bmcd_pre_burst.v
rtl/pre/bmcd_pre_front.v
rtl/pre/bmcd_pre_farrow.v
rtl/pre/bmcd_pre_back.v
rtl/pre/bmcd_pre_lane.v
rtl/pre/bmcd_pre.v
