#!/usr/bin/env bash
# ============================================================================
# oc_gls_piece.sh : one netlist piece into a Verilator library
# ============================================================================

set -euo pipefail
piece=$1
dir=$2
step() {
  /usr/bin/time -a -o "$dir/$piece.time" -f "$piece $1 %e s %M KB" "${@:2}"
}

# Cell functions from the Liberty files
step yosys yosys -q -l "$dir/$piece.yosys.log" -p "read_liberty -ignore_miss_func $GLS_LIBS; \
  read_verilog -sv -lib syn/oc_macros_bb.sv; read_verilog $dir/$piece.v; \
  hierarchy -check -top $piece; flatten; rename -hide; opt_clean -purge; \
  select -assert-none t:*_ASAP7_75t_R; write_verilog -noattr $dir/$piece.flat.v"

# Library and wrapper
step verilator "$VERILATOR" --cc --no-timing -Wno-fatal -Wno-lint -Wno-style -fno-dfg \
  --x-assign unique --x-initial unique --top-module "$piece" --prefix "V$piece" \
  --lib-create "$piece" --Mdir "$dir/$piece.vl" "$dir/$piece.flat.v" $GLS_MACROS \
  > "$dir/$piece.verilator.log" 2>&1
step compile make -s -C "$dir/$piece.vl" -f "V$piece.mk" "lib$piece.a" \
  OPT_FAST="$GLS_OPT_FAST" OPT_SLOW=-O0 > "$dir/$piece.compile.log" 2>&1
rm -f "$dir/$piece.flat.v" "$dir/$piece.vl"/*.o "$dir/$piece.vl"/*.gch
