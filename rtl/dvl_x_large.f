-F dvl_files.f
-GVLEN=2048
-GNLANES=8
-GAXI_DATA_W=512
-GNTRK=64
-GLQ_DEPTH=8
-GSQ_DEPTH=8
-GWBQ_DEPTH=8
-GNRP=128
-GTLB_SETS=16
-GTLB_WAYS=4
-GTLB_SP=8
-GNWALK=2
-GNADDR=4
-GNPARK=8
-GPA_W=56
