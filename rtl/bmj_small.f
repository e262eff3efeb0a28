-f rtl/bmj_files.f
-GDATA_W=64
-GN_CONN=1024
-GN_QP=16
-GN_RTAG=16
-GN_WBURST=32
-GN_LISTEN=16
-GN_RING=4
