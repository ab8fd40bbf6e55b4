+incdir+rtl
-f rtl/common.f
-f rtl/ctrl.f
-f rtl/aes.f
-f rtl/gcm.f
-f rtl/etx.f
-f rtl/irx_front.f
-f rtl/irx.f
-f rtl/top.f
