#!/usr/bin/env bash
set -euo pipefail

top=${1:-ozp_pka}
params=${SYNTH_PARAMS:-}

# A parameter override gets its own folder, named after it (ozp_pka_NUM_PE2).
suffix=""
for param in $params; do
  [[ $param =~ ^[A-Z_][A-Z0-9_]*=[0-9]+$ ]] || { echo "synth: SYNTH_PARAMS takes NAME=number, not $param" >&2; exit 1; }
  suffix+="_${param/=/}"
done
out=${SYNTH_DIR:-build/synth}/$top$suffix
platforms=${FLOW_HOME:-/opt/orfs/flow}/platforms
lib_dir=$platforms/asap7/lib/NLDM

# SLOW CORNER LIBRARIES
mkdir -p "$out/lib"
cell_libs=()
for name in \
  asap7sc7p5t_AO_RVT_SS_nldm_211120 \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
  asap7sc7p5t_OA_RVT_SS_nldm_211120 \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120; do
  zcat "$lib_dir/$name.lib.gz" > "$out/lib/$name.lib"
  cell_libs+=("$out/lib/$name.lib")
done
cell_libs+=("$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")

export SYNTH_TOP=$top
export SYNTH_OUT=$out
export SYNTH_PARAMS=$params
export SYNTH_CELL_LIBS="${cell_libs[*]}"
export SYNTH_MACRO_LIBS="$lib_dir/fakeram7_2048x39.lib $lib_dir/fakeregfile_128x64.lib"
export SYNTH_PERIOD=$(awk '$2 == "clock_period" { print $3 }' syn/constraints.sdc)
export SYNTH_ADDER_MAP=$platforms/common/lcu_kogge_stone.v

# SYNTHESIS
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -c syn/synth.tcl

# TIMING
sta -no_init -no_splash -threads 2 -exit syn/sta.tcl > "$out/sta.log"

# SUMMARY
python3 syn/synth_report.py "$out"
