tb/dvl_tb.vlt
+incdir+tb
tb/dvl_tb_pkg.sv
tb/env/dvl_tb_issue.sv
tb/env/dvl_tb_lanes.sv
tb/env/dvl_tb_ptw.sv
tb/env/dvl_tb_axi_mem.sv
checkers/dvl_port_checker.sv
checkers/dvl_opq_checker.sv
checkers/dvl_agen_checker.sv
checkers/dvl_axi_checker.sv
checkers/dvl_ldal_checker.sv
checkers/dvl_stb_checker.sv
checkers/dvl_tlb_checker.sv
checkers/dvl_tlb_park_checker.sv
checkers/dvl_trk_checker.sv
tb/dvl_tb_top.sv
