-GDATA_W=64
-GN_QP=16
-f dv/unit/host/host.f
