rtl/in/bmcd_in_counter.v
rtl/in/bmcd_in_power.v
rtl/in/bmcd_in.v
