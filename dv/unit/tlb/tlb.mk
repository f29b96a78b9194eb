TLB_CFG ?= server
TLB_SEED ?= 1

.PHONY: unit-tlb
unit-tlb:
	dv/unit/tlb/run.sh $(TLB_CFG) $(TLB_SEED)
