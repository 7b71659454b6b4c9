#!/usr/bin/env bash
# usage: cocotb-run.sh BUILD_DIR TOPLEVEL TEST_MODULE SEED FILE.f [more simulator arguments]
# runs one cocotb module on Poppy and leaves results.xml in BUILD_DIR
set -euo pipefail
build="$1"
top="$2"
module="$3"
seed="$4"
filelist="$5"
shift 5
root="$(cd "$(dirname "$0")/.." && pwd)"
mkdir -p "$build"
build="$(cd "$build" && pwd)"
filelist="$(cd "$(dirname "$filelist")" && pwd)/$(basename "$filelist")"
rm -f "$build/results.xml"
libpython="${COCOTB_POPPY_LIBPYTHON:-$(python3 -m cocotb_tools.config --libpython)}"
entry="${COCOTB_POPPY_ENTRY:-$(python3 -m cocotb_tools.config --pygpi-entry-point)}"
vpi="${COCOTB_POPPY_VPI:-$(cocotb-config --lib-name-path vpi icarus)}"
cd "$build"
export COCOTB_TEST_MODULES="$module"
export COCOTB_TOPLEVEL="$top"
export COCOTB_RANDOM_SEED="$seed"
export COCOTB_RESULTS_FILE="$build/results.xml"
export PYGPI_PYTHON_BIN="$(command -v python3)"
export GPI_USERS="$libpython;$entry"
export PYTHONPATH="$root/dv/tb:$root/dv/tests:$root/dv/unit${PYTHONPATH:+:$PYTHONPATH}"
status=0
poppy sim -F "$filelist" --top "$top" --seed "$seed" --timescale 1ns/1ps \
  -vpi "$vpi" "$@" > "$build/sim.log" 2>&1 || status=$?
exec python3 "$root/dv/check_results.py" "$build/results.xml" "$build/sim.log" "$status"
