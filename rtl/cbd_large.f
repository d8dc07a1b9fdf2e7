// Large build
-f rtl/cbd_common.f
-GNUM_LINKS=32
-GWINDOW_DEPTH=32
-GDELAY_DEPTH=128
