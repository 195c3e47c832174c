#!/bin/bash
# tools/impl_equiv.sh UNIT NETLIST WORK_DIR LIB... : eqcheck of one netlist against the unit's reference
unit=$1 netlist=$2 work=$3
shift 3
synth=$(dirname "$work")/synth

rm -rf "$work" && mkdir -p "$work/in"
if [ ! -f "$netlist" ] || [ ! -f "$synth/ref/$unit.ref.v" ]; then
  echo 5 > "$work/exit_code"
  echo "missing input: $netlist or $synth/ref/$unit.ref.v" > "$work/out.txt"
  exit 1
fi
cp "$synth/ref/$unit.ref.v" "$synth/ref/$unit.ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/net.v"
cp -r "$synth/stages" "$work/in/stages"

libs=$(printf "'%s', " "$@")

# reads past an end and other x of the RTL may take any value in the netlist,
# as synthesis says where its findings name them
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$synth/findings.txt" 2>/dev/null; then
  golden_x=dont_care
fi
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/$unit.ref.v', 'in/$unit.ref.v.boxes']
  - ['in/net.v', 'in/$unit.ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 1800
threads: ${EQUIV_THREADS:-1}
JOB
# units whose check finds no register relation from an arbitrary power-up
# start both designs from reset instead
if [ -n "$EQUIV_RESET" ]; then
  printf 'reset: {%s: 0}\nreset_cycles: 2\n' "$EQUIV_RESET" >> "$work/job.yaml"
fi

cd "$work" && eqcheck --config job.yaml > out.txt 2>&1
code=$?
echo $code > exit_code
exit $code
