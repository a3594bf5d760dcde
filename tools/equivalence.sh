#!/bin/bash
# Equivalence of a netlist with its RTL or with a golden netlist

set -u -o pipefail

for name in EQUIV_DIR EQUIV_TOP EQUIV_NETLIST EQUIV_LIBS EQUIV_CLOCK; do
  if [ -z "${!name:-}" ]; then
    echo "equivalence: $name is not set"
    exit 1
  fi
done
params=${EQUIV_PARAMS:-}
boxes=${EQUIV_BLACKBOXES:-}
threads=${EQUIV_THREADS:-4}
wall=${EQUIV_WALL_S:-3600}
resets=${EQUIV_RESET:-}
control_rule=${EQUIV_CONTROL_RULE:-on}
reset_cycles=${EQUIV_RESET_CYCLES:-4}

mkdir -p "$EQUIV_DIR/in"
work=$(realpath "$EQUIV_DIR")
cd "$work" || exit 1
rm -f verdict.txt report.json eqcheck.log

verdict() {
  echo "equivalence $1" > verdict.txt
  echo "equivalence: $1"
}

if [ -z "${EQUIV_GOLDEN:-}" ] && [ -z "${EQUIV_FILELIST:-}" ]; then
  verdict "not run: neither a golden netlist nor a file list is given"
  exit 1
fi

# Copy the netlist one folder below, since eqcheck takes no link and no input in its own folder
if [ ! -f "$EQUIV_NETLIST" ]; then
  verdict "not run: $EQUIV_NETLIST is missing"
  exit 1
fi
cp "$EQUIV_NETLIST" in/net.v

libs=$(printf "'%s', " $EQUIV_LIBS)
if [ -n "${EQUIV_GOLDEN:-}" ]; then
  # Golden netlist: registers pair one to one, as layout keeps them
  cp "$EQUIV_GOLDEN" in/golden.v
  golden_x=free
  cat > job.yaml <<EOF
input_paths:
  - ['in/golden.v']
  - ['in/net.v']
verilog_design1_top: '$EQUIV_TOP'
verilog_design2_top: '$EQUIV_TOP'
liberty_files: [${libs%, }]
clock: ['$EQUIV_CLOCK']
threads: $threads
budget_wall_s: $wall
report_json: report.json
log_file: eqcheck.log
EOF
else
  # Reference from the RTL, with the parameters and black boxes of synthesis
  ref_args=(--top "$EQUIV_TOP" -o in/ref.v --findings in/findings.txt --ignore-assertions)
  for lib in $EQUIV_LIBS; do
    ref_args+=(--lib "$lib")
  done
  for box in $boxes; do
    ref_args+=(--blackbox "$box")
  done
  for param in $params; do
    ref_args+=(-G "$param")
  done
  echo "equivalence: writing the reference"
  if ! gatesyn ref "${ref_args[@]}" -f "$EQUIV_FILELIST" > ref.log 2>&1; then
    tail -20 ref.log
    verdict "not run: the reference could not be written (see $work/ref.log)"
    exit 1
  fi

  # Let an x of the reference take any value where the findings name one, as gatesyn ref advises
  golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case)\b' in/findings.txt; then
    golden_x=dont_care
  fi

  # Job, with the inner stages of synthesis as hints, from the named resets
  hints=
  if [ -d in/stages ]; then
    hints="hints: ['in/stages']"
  fi
  reset_lines=
  if [ -n "$resets" ]; then
    reset_map=$(printf "%s, " $resets | sed -e 's/=/: /g' -e 's/, $//')
    reset_lines="reset: {$reset_map}
reset_cycles: $reset_cycles"
  fi
  cat > job.yaml <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$EQUIV_TOP'
verilog_design2_top: '$EQUIV_TOP'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$EQUIV_CLOCK']
control_rule: $control_rule
$reset_lines
$hints
threads: $threads
budget_wall_s: $wall
report_json: report.json
log_file: eqcheck.log
EOF
fi

# Prove; only exit 0 is a proof
echo "equivalence: proving $EQUIV_NETLIST against ${EQUIV_GOLDEN:-the RTL of $EQUIV_TOP} (golden_x $golden_x)"
eqcheck --config job.yaml > eqcheck.out 2>&1
status=$?
tail -5 eqcheck.out
case $status in
  0) verdict "proven" ;;
  1) verdict "not equivalent (see $work/eqcheck.out)" ;;
  2) verdict "undecided (see $work/eqcheck.out)" ;;
  3) verdict "netlist refused (see $work/eqcheck.out)" ;;
  4) verdict "job, library or reference refused (see $work/eqcheck.out)" ;;
  *) verdict "not run: exit status $status (see $work/eqcheck.out)" ;;
esac
[ $status -eq 0 ]
