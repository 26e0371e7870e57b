#!/usr/bin/env bash
set -euo pipefail

unit=$1
work=$2
threads=$3
flow=(make --no-print-directory -C "${FLOW_HOME:-/opt/orfs/flow}" DESIGN_CONFIG="$PWD/syn/pnr/config.mk"
  WORK_HOME="$work" NUM_CORES="$threads")

# HARDENED BLOCKS
# Each block is a design of its own, named after its parent as the flow's
# BLOCKS mechanism expects. The flow looks for the block's Liberty under one
# typical name, and the abstract step writes one per corner, so the slow view
# is copied to that name.
blocks=$("${flow[@]}" -s UNIT="$unit" --eval 'print-blocks: ; @echo $(BLOCKS)' print-blocks)
for block in $blocks; do
  nickname=${unit}_$block
  "${flow[@]}" UNIT="$block" DESIGN_NICKNAME="$nickname" finish generate_abstract
  results=$work/results/asap7/$nickname/base
  cp "$results/${block}_WC.lib" "$results/${block}_typ.lib"
  python3 syn/pnr/check_reports.py "$work" "$nickname"
done

# UNIT
"${flow[@]}" UNIT="$unit" finish
python3 syn/pnr/check_reports.py "$work" "$unit"
