#!/usr/bin/env bash
# =============================================================================
# gls.sh : gate-level runs of the 8-channel netlist
# =============================================================================

set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
GLS_DIR=$ROOT/dv/gls
export BK_BUILD_ROOT=${BK_BUILD_ROOT:-$ROOT/build}
BUILD=$BK_BUILD_ROOT/gls
NETLIST=${GLS_NETLIST:-$ROOT/build/syn/results/ihp-sg13g2/bk_dtof_sensor/ch8/1_2_yosys.v}
CELL_DIR=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell
CELL_LIB=$CELL_DIR/lib/sg13g2_stdcell_typ_1p20V_25C.lib
TESTS=${GLS_TESTS:-test_quiet_scene}
GLS_MEM_GB=${GLS_MEM_GB:-10}

# Yosys's ABC can hang when TMPDIR is a long path
export TMPDIR=/tmp

CELL_MODELS=("$CELL_DIR/verilog/sg13g2_stdcell.v" "$CELL_DIR/verilog/sg13g2_udp.v")

for file in "$NETLIST" "${CELL_MODELS[@]}" "$CELL_LIB"; do
  if [ ! -f "$file" ]; then
    echo "gls: $file is missing" >&2
    exit 1
  fi
done
mkdir -p "$BUILD"
exec > >(tee "$BUILD/gls.log") 2>&1

# The synthesis writes the revision of its RTL next to the netlist once the
# netlist is made. A netlist without that file, or newer than it, was made
# some other way and is reported as of unknown revision.
REVISION_FILE=$(dirname "$NETLIST")/revision.txt
REVISION=
if [ -f "$REVISION_FILE" ] && [ ! "$NETLIST" -nt "$REVISION_FILE" ]; then
  REVISION=$(cat "$REVISION_FILE")
fi
REVISION=${REVISION:-unknown}
echo "gls: netlist $NETLIST"
echo "gls: synthesized from revision $REVISION"

# The kit's SRAM models in their functional form, for the macros of the
# netlist. The timing form takes its delayed inputs from specify blocks,
# which neither simulator runs here.
SRAM_DIR=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
mapfile -t MACROS < <(grep -o 'RM_IHPSG13_[12]P_[0-9]*x[0-9]*_c[0-9]_bm_bist' "$NETLIST" | sort -u)
if [ "${#MACROS[@]}" -eq 0 ]; then
  echo "gls: no SRAM macro found in $NETLIST" >&2
  exit 1
fi
SRAM_MACROS=()
for macro in "${MACROS[@]}"; do
  SRAM_MACROS+=("$SRAM_DIR/$macro.v")
done
SRAM_MODELS=("$SRAM_DIR/RM_IHPSG13_1P_core_behavioral_bm_bist.v"
  "$SRAM_DIR/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"
  "${SRAM_MACROS[@]}")
for file in "${SRAM_MODELS[@]}"; do
  if [ ! -f "$file" ]; then
    echo "gls: $file is missing" >&2
    exit 1
  fi
done
printf '%s\n' "${SRAM_MODELS[@]}" > "$BUILD/sram_models.txt"

# -----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# -----------------------------------------------------------------------------

SECONDS=0
iverilog -g2012 -gno-specify -DFUNCTIONAL -s tb_gls_reset -o "$BUILD/reset.vvp" \
  "$GLS_DIR/tb_gls_reset.sv" "$NETLIST" "${CELL_MODELS[@]}" \
  "${SRAM_MODELS[@]}"
vvp -n "$BUILD/reset.vvp" | tee "$BUILD/reset.log"
echo "gls: reset run took $SECONDS s"
grep -q "^GLS RESET PASS" "$BUILD/reset.log" || { echo "gls: reset check failed" >&2; exit 1; }

# -----------------------------------------------------------------------------
# Top-level test in Verilator
# -----------------------------------------------------------------------------

# The kit's cell models do not build in Verilator, so the cells are replaced
# by their Liberty functions. Only the cells are flattened, which keeps the
# unit instances that the testbench monitors. The SRAM macros stay black
# boxes here, read from their own model files only, because Yosys cannot
# parse the real-valued timing of the core models that Verilator builds. A converted netlist newer than
# the synthesized one, and made from the same file, is kept.
SECONDS=0
SOURCE_STAMP=$BUILD/netlist_cells.source
if [ ! "$BUILD/netlist_cells.v" -nt "$NETLIST" ] ||
  [ "$(cat "$SOURCE_STAMP" 2>/dev/null)" != "$NETLIST" ]; then
  yosys -q -l "$BUILD/netlist.log" -p "
  read_liberty -ignore_miss_func $CELL_LIB
  read_verilog -lib -DFUNCTIONAL ${SRAM_MACROS[*]}
  read_verilog $NETLIST
  hierarchy -top bk_dtof_sensor
  setattr -mod -set keep_hierarchy 1 *
  setattr -mod -unset keep_hierarchy sg13g2_*
  flatten
  hierarchy -top bk_dtof_sensor
  opt_clean -purge
  write_verilog -noattr $BUILD/netlist_cells.v
"
  echo "$NETLIST" > "$SOURCE_STAMP"
  echo "gls: netlist conversion took $SECONDS s"
fi

# Each process of the build is held to GLS_MEM_GB of address space, so a
# build that outgrows a shared machine stops with an error.
# The file name keeps the test out of the CI suite, which has no netlist.
SECONDS=0
rm -f "$BUILD"/figures/gls_*.json
prlimit --as=$((GLS_MEM_GB << 30)) \
  "${PYTHON:-python3}" -m pytest "$GLS_DIR/gls_top.py" -q -p no:cacheprovider -k "$TESTS"
echo "gls: top-level build and test took $SECONDS s"
cat "$BUILD"/figures/gls_*.json
echo "gls: passed on the netlist of revision $REVISION"
