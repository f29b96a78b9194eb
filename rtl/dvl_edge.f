-F dvl_files.f
-GVLEN=256
-GNLANES=2
-GAXI_DATA_W=128
-GNTRK=16
-GLQ_DEPTH=4
-GSQ_DEPTH=4
-GWBQ_DEPTH=8
-GNRP=32
-GTLB_SETS=4
-GTLB_WAYS=4
-GTLB_SP=4
-GNWALK=1
-GNADDR=1
-GNPARK=4
-GPA_W=48
