rtl/lvr_tel.v
rtl/lvr_tel_lid.v
rtl/lvr_tel_rail.v
rtl/lvr_tel_phase.v
rtl/lvr_tel_mac.v
rtl/lvr_tel_sine.v
