#!/bin/sh
# usage: run.sh [config] [seed]; builds under build/d_tlb/<config>
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
cfg=${1:-server}
seed=${2:-1}
out=$root/build/d_tlb/$cfg
verilator --binary -j 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  $(grep '^-G' $root/rtl/dvl_$cfg.f) --top-module tb_tlb -Mdir $out -o Vtb_tlb \
  -F $root/dv/unit/tlb/tb_tlb.f
$out/Vtb_tlb +seed=$seed
