#!/usr/bin/env bash
# usage: equiv-run.sh WORK_DIR NETLIST STAGES_DIR THREADS BUDGET_S LIBERTY...
# EQUIV_TOP names the top module, ep_bc unless set
# EQUIV_RESET names an active-low reset from which both designs start, if set
# proves NETLIST equal to WORK_DIR/in/ref.v with eqcheck; only a proof passes
set -euo pipefail
work="$1"
netlist="$2"
stages="$3"
threads="$4"
budget="$5"
top="${EQUIV_TOP:-ep_bc}"
shift 5

fail() {
  echo "FAIL: $*"
  exit 1
}

[ -s "$netlist" ] || fail "no netlist $netlist"
[ -s "$work/in/ref.v" ] || fail "no reference $work/in/ref.v"
[ -f "$stages/hints.lec" ] || fail "no synthesis stages in $stages"
[ $# -gt 0 ] || fail "no Liberty file"

# eqcheck refuses paths through symbolic links and inputs beside its job,
# so the inputs are copied one folder below the real working folder
work="$(realpath "$work")"
netlist="$(realpath "$netlist")"
stages="$(realpath "$stages")"
rm -rf "$work/in/net.v" "$work/in/stages" "$work/job.yaml" "$work/report.json" "$work/eqcheck.log" "$work/run.log"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

libs=""
for lib in "$@"; do
  [ -s "$lib" ] || fail "no Liberty file $lib"
  libs="${libs:+$libs, }'$(realpath "$lib")'"
done

# no cell is taken out of a routed netlist, because the checker drops fill and
# decap cells, which have no pins, and lets off antenna diodes, which only load
# a net
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# two versions whose registers do not pair one to one are compared from reset
if [ -n "${EQUIV_RESET:-}" ]; then
  printf 'reset: {%s: 0}\nreset_cycles: 1\n' "$EQUIV_RESET" >> "$work/job.yaml"
fi

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep -h "Verdict" run.log || true

python3 - "$status" <<'PY' || exit 1
import json
import sys

status = int(sys.argv[1])
try:
    report = json.load(open("report.json"))
except (OSError, ValueError) as error:
    print(f"FAIL: no report from the checker ({error}), exit {status}")
    sys.exit(1)
counted = report.get("counted", {})
compared = report.get("comparison", {})
print(f"verdict {report.get('verdict')}, exit {status}, "
      f"{counted.get('outputs_compared')} outputs and {counted.get('box_pins_compared')} macro pins compared, "
      f"{compared.get('differences_found')} differences, registers {counted.get('stores')}, "
      f"instances dropped {counted.get('instances_dropped')}, loads let off {counted.get('sinks_let_off')}, "
      f"{report.get('resources', {}).get('wall_s', 0):.0f} s")
if status != 0 or report.get("verdict") != "EQUIVALENT" or report.get("exit_code") != 0:
    print("FAIL: not proved equivalent (exit 1 is a difference, 2 no answer within the budget)")
    sys.exit(1)
PY
