// Small build
-f rtl/cbd_common.f
-GNUM_LINKS=8
-GWINDOW_DEPTH=16
-GDELAY_DEPTH=64
