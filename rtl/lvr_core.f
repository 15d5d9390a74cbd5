+incdir+rtl/include
-f rtl/flist/frame.f
-f rtl/flist/reg.f
-f rtl/flist/loop.f
-f rtl/flist/comp.f
-f rtl/flist/pwm.f
-f rtl/flist/nlt.f
-f rtl/flist/prot.f
-f rtl/flist/isn.f
-f rtl/flist/tel.f
