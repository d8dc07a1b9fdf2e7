-f dv/ctrl/tb_cbd_ctrl.f
-GNUM_LINKS=8
-GWINDOW_DEPTH=16
-GDELAY_DEPTH=64
