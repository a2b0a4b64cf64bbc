#!/usr/bin/env bash
# usage: run_reset.sh <netlist> <output folder>
set -euo pipefail
cd "$(dirname "$0")/../.."

netlist=$1
out=$2
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell

# icarus
if ! command -v iverilog >/dev/null; then
  sudo=""
  [ "$(id -u)" -eq 0 ] || sudo=sudo
  $sudo apt-get install -y iverilog
fi
command -v iverilog >/dev/null || { echo "FAIL reset_from_x: iverilog missing"; exit 1; }

# Icarus 12 leaves the delayed clock and data of the platform flop models undriven, so every flop
# stays X. Version 13 copies them from the pins.
version=$(iverilog -V 2>/dev/null | sed -n '1s/^Icarus Verilog version \([0-9]*\).*/\1/p')
if [ -z "$version" ] || [ "$version" -lt 13 ]; then
  echo "FAIL reset_from_x: Icarus Verilog 13 or later needed, found '$(iverilog -V 2>&1 | head -n 1)'"
  exit 1
fi

# inputs
[ -f "$netlist" ] || { echo "FAIL reset_from_x: no netlist $netlist"; exit 1; }
ls "$cells"/*RVT*.v "$cells"/empty.v >/dev/null || { echo "FAIL reset_from_x: no cell models in $cells"; exit 1; }

# SYNTHESIS drops the concurrent assertions of the macro models, which Icarus cannot parse.
mkdir -p "$out"
iverilog -V 2>/dev/null | head -n 1 | tee "$out/build.log"
iverilog -g2012 -DSYNTHESIS -s tb_reset -o "$out/tb_reset.vvp" dv/gls/tb_reset.sv "$netlist" \
  $(cat rtl/shm_models.f) "$cells"/*RVT*.v "$cells"/empty.v >> "$out/build.log" 2>&1 ||
  { cat "$out/build.log"; echo "FAIL reset_from_x: build failed"; exit 1; }

# run
set +e
vvp -n "$out/tb_reset.vvp" > "$out/sim.log" 2>&1
status=$?
set -e
cat "$out/sim.log"
if [ "$status" -ne 0 ] || ! grep -q '^PASS reset_from_x' "$out/sim.log"; then
  grep -q '^FAIL reset_from_x' "$out/sim.log" || echo "FAIL reset_from_x: exit $status, no PASS line"
  exit 1
fi
