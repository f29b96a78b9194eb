-F dvl_files.f
-GVLEN=2048
-GNLANES=1
-GAXI_DATA_W=512
-GNTRK=4
-GLQ_DEPTH=4
-GSQ_DEPTH=4
-GWBQ_DEPTH=4
-GNRP=8
-GTLB_SETS=4
-GTLB_WAYS=2
-GTLB_SP=2
-GNWALK=1
-GNADDR=2
-GNPARK=4
-GPA_W=48
