#!/usr/bin/env bash
set -euo pipefail

unit=$1
work=$2
threads=$3
flow=(make --no-print-directory -C "${FLOW_HOME:-/opt/orfs/flow}" DESIGN_CONFIG="$PWD/syn/pnr/config.mk"
  WORK_HOME="$work" NUM_CORES="$threads")

# HARDENED BLOCKS
# A design's blocks are laid out and checked before the design itself, each
# under its parent's nickname as the flow's BLOCKS expects, and their own
# blocks before them. The flow looks for a block's Liberty under one typical
# name, and the abstract step writes one per corner, so the slow view is
# copied to that name.
layout() {
  local design=$1
  local nickname=$2
  shift 2
  local blocks block results
  blocks=$("${flow[@]}" -s UNIT="$design" DESIGN_NICKNAME="$nickname" \
    --eval 'print-blocks: ; @echo $(BLOCKS)' print-blocks)
  for block in $blocks; do
    layout "$block" "${nickname}_$block" finish generate_abstract
    results=$work/results/asap7/${nickname}_$block/base
    cp "$results/${block}_WC.lib" "$results/${block}_typ.lib"
  done
  "${flow[@]}" UNIT="$design" DESIGN_NICKNAME="$nickname" "$@"
  python3 syn/pnr/check_reports.py "$work" "$nickname"
}

# UNIT
layout "$unit" "$unit" finish
