#!/usr/bin/env bash
# usage: equiv.sh UNIT UNIT_DIR "PARAMETERS" "CELL_LIBS" "MACRO_MODELS" RTL_FILES..
set -euo pipefail

unit=$1
unit_dir=$(realpath "$2")
parameters=$3
cell_libs=$4
macro_models=$(realpath $5)
shift 5
sources=$(realpath "$@")
include_dir=$(realpath rtl)

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below it.
work=$unit_dir/equiv
rm -rf "$work"
mkdir -p "$work/in"
cp "$unit_dir/results/asap7/$unit/base/6_final.v" "$work/in/net.v"
cp -r "$unit_dir/synth/stages" "$work/in/stages"
cd "$work"

# REFERENCE
# The macro models only declare the macros' pins, as every macro is a box.
macros=$(for model in $macro_models; do basename "$model" .sv; done | grep -v '_model$')
gatesyn ref --top "$unit" \
  $(for parameter in $parameters; do echo "-G $parameter"; done) \
  $(for lib in $cell_libs; do echo "--lib $lib"; done) \
  $(for macro in $macros; do echo "--blackbox $macro"; done) \
  -I "$include_dir" --findings in/findings.txt -o in/ref.v $sources $macro_models

# An x in the reference may take any value only where the findings name one.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' in/findings.txt; then
  golden_x=dont_care
fi

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files: [$(echo $cell_libs | sed 's/ /, /g')]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: 3600"
} > job.yaml

# The report reader takes the result from a file of its own, in plain words.
status=0
eqcheck --config job.yaml || status=$?
case $status in
  0) echo "equal" > result ;;
  1) echo "not equal" > result ;;
  2) echo "no answer" > result ;;
  *) echo "not run (exit $status)" > result ;;
esac
exit $status
