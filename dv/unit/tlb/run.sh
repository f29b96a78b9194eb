#!/bin/sh
# usage: run.sh [config] [seed]; builds under build/d_tlb/<config>
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
cfg=${1:-server}
seed=${2:-1}
out=$root/build/d_tlb/$cfg
verilator --binary -j 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style -I$root/rtl \
  $(grep '^-G' $root/rtl/dvl_$cfg.f) --top-module tb_tlb -Mdir $out -o Vtb_tlb \
  $root/rtl/dvl_tlb_array.v $root/rtl/dvl_tlb_park.v $root/rtl/dvl_tlb_attr.v $root/rtl/dvl_tlb.v \
  $root/dv/checkers/dvl_tlb_checker.sv $root/dv/unit/tlb/tb_tlb.sv
$out/Vtb_tlb +seed=$seed
