rtl/csl_pkg.sv
rtl/front/csl_timebase.sv
rtl/front/csl_strobe_gen.sv
rtl/front/csl_ic_blank.sv
rtl/front/csl_ic_dc.sv
rtl/front/csl_ic_notch.sv
rtl/front/csl_ic_requant.sv
rtl/front/csl_ic_servo.sv
rtl/front/csl_ic_hist.sv
rtl/front/csl_ic_packer.sv
rtl/front/csl_front.sv
rtl/chk/csl_front_chk.sv
rtl/chk/csl_ic_notch_chk.sv
