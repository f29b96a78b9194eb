-F dvl_files.f
-GVLEN=128
-GNLANES=1
-GAXI_DATA_W=64
-GNTRK=4
-GLQ_DEPTH=2
-GSQ_DEPTH=2
-GWBQ_DEPTH=2
-GNRP=8
-GTLB_SETS=2
-GTLB_WAYS=2
-GTLB_SP=2
-GNWALK=1
-GNADDR=1
-GNPARK=2
-GPA_W=40
