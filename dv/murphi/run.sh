#!/bin/sh
# usage: run.sh BUILD_DIR
set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi
build=$1
here=$(cd "$(dirname "$0")" && pwd)
cc=${CC:-cc}

for tool in rumur "$cc"; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "error: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$build" || exit 1

# the message model checks progress as a deadlock, the pipeline model as a
# liveness property, because its clock rule is always enabled
check() {
  model=$1
  deadlock=$2
  log=$build/$model.log
  echo "== $model"
  rumur --deadlock-detection "$deadlock" --pack-state off -s 1000000000 \
    -o "$build/$model.c" "$here/$model.m" || return 1
  "$cc" -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread || return 1
  start=$(date +%s)
  "$build/$model" >"$log" 2>&1
  status=$?
  end=$(date +%s)
  grep -v '^	 thread\|liveness constraints proved' "$log" | sed -n '/^Status:/,$p'
  echo "wall time: $((end - start)) s"
  if [ $status -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "error: $model failed, trace in $log" >&2
    return 1
  fi
}

fail=0
check trk_msg stuck || fail=1
check trk_pipe off || fail=1
exit $fail
