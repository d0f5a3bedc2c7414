#!/bin/sh
# Synthesize and time the design on ASAP7
#
# Usage: syn/synth.sh main [unit...]     main build (P=8), one unit at a time
#        syn/synth.sh default [unit...]  default build (P=64), one unit at a time
#        syn/synth.sh small [unit...]    small build (P=4), for the gate-level check
#
# A unit named in SYNTH_HIER keeps its own modules and synthesizes each
# distinct one once, with the shared leaves folded into them. Such a unit
# with more than SYNTH_PART_CELLS cells is timed in parts: the unit with
# every part below it reduced to its ports, whose pins are then timed as
# ports, and each part once in the same way. The parts are the modules with
# more than one instance and 20,000 cells, and then the largest submodule
# of any part that still has more than SYNTH_PART_CELLS cells. Every other
# unit is timed whole.
set -eu

build=${1:-main}
part_cells=${SYNTH_PART_CELLS:-1000000}
shift || true
root=$(cd "$(dirname "$0")/.." && pwd)
out_root=$root/build/syn
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
lib_dir=$platform/lib/NLDM
export TMPDIR=/tmp

# Unpack the slow-corner (WC) libraries of the flow
mkdir -p "$out_root/lib"
libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  target=$out_root/lib/asap7sc7p5t_$name.lib
  # Unpack to a private name first, because several units can start at once
  if [ ! -s "$target" ]; then
    gzip -dc "$lib_dir/asap7sc7p5t_$name.lib.gz" > "$target.$$"
    mv "$target.$$" "$target"
  fi
  libs="$libs $target"
done
dff_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
export ZM_DFF_LIB=$dff_lib
export ZM_LIBS="$libs $dff_lib"
macros=""
for name in 64x256 128x64 256x32 256x256 2048x39; do
  macros="$macros $lib_dir/fakeram7_$name.lib"
done
export ZM_MACRO_LIBS=$macros

# Pick the tops and their parameters
case $build in
  main)
    params="-G P=8 -G NTAPS=15 -G NPHASES=32"
    tops=${*:-zm_ctl zm_ingress zm_cdeq zm_tr zm_mimo zm_adapt zm_sync zm_foe zm_cpr zm_demap zm_mon}
    ;;
  small)
    params="-G P=4 -G NTAPS=25 -G NPHASES=16"
    tops=${*:-zm_ctl zm_ingress zm_cdeq zm_tr zm_mimo zm_adapt zm_sync zm_foe zm_cpr zm_demap zm_mon}
    ;;
  default)
    params="-G P=64 -G NTAPS=15 -G NPHASES=32"
    tops=${*:-zm_ctl zm_ingress zm_cdeq zm_tr zm_mimo zm_adapt zm_sync zm_foe zm_cpr zm_demap zm_mon}
    ;;
  *)
    echo "synth: unknown build $build" >&2
    exit 2
    ;;
esac

for top in $tops; do
  out=$out_root/$build/$top
  case $top in
    zm_top) keep="zm_top/c:u_* %M" ;;
    *) keep="" ;;
  esac
  leaves=""
  case " ${SYNTH_HIER:-} " in
    *" $top "*) leaves="zm_sincos zm_cmul zm_delay" ;;
  esac

  # Keep only the parameters that this top declares
  top_params=""
  for param in $params; do
    [ "$param" = "-G" ] && continue
    name=${param%%=*}
    if [ "$top" = zm_top ] || grep -qE "parameter +$name\b" "$root"/rtl/*/"$top".v; then
      top_params="$top_params -G $param"
    fi
  done

  # Start from an empty folder, so that no result of an earlier run is read
  rm -rf "$out"
  mkdir -p "$out"
  echo "synth: $build $top yosys"
  start=$(date +%s)
  (cd "$root" && ZM_TOP=$top ZM_OUT=$out ZM_PARAMS="$top_params" ZM_KEEP="$keep" ZM_HIER="$leaves" \
    yosys -q -l "$out/yosys.log" -c "$root/syn/synth.tcl") || {
    echo "synth: $build $top failed, see $out/yosys.log" >&2
    exit 1
  }
  # The small build is synthesized only for the gate-level check
  if [ "$build" = small ]; then
    echo "synth: $build $top netlist ($(($(date +%s) - start)) s in yosys)"
    continue
  fi
  cells=$(python3 "$root/syn/report.py" --cells "$out/area.json")
  echo "synth: $build $top sta of $cells cells ($(($(date +%s) - start)) s in yosys)"
  if [ -z "$leaves" ] || [ "$cells" -le "$part_cells" ]; then
    ZM_TOP=$top ZM_OUT=$out sta -no_init -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1 || {
      echo "synth: $build $top timing failed, see $out/sta.log" >&2
      exit 1
    }
    echo "synth: $build $top done ($(($(date +%s) - start)) s)"
    continue
  fi

  # Time the unit with every part below it reduced to its ports, then each
  # part once with the same rule below it
  parts=$(python3 "$root/syn/report.py" --parts "$out/area.json" "$top" "$part_cells")
  echo "synth: $build $top parts: $top $parts"
  echo "$top $parts" > "$out/parts.txt"
  for part in $top $parts; do
    mkdir -p "$out/sta/$part"
    echo "synth: $build $top sta of $part"
    awk -v part="$part" -v cut=" $parts " '
      /^module / { name = $2; sub(/\(.*/, "", name); full = (name == part || index(cut, " " name " ") == 0); header = 1 }
      full || header || /^ *(input|output|inout) / || /^endmodule/ { print }
      header && /;/ { header = 0 }
    ' "$out/netlist.v" > "$out/sta/$part/netlist.v"
    ZM_TOP=$part ZM_OUT=$out/sta/$part ZM_NETLIST=$out/sta/$part/netlist.v ZM_STUBS="$parts" \
      sta -no_init -exit "$root/syn/sta.tcl" > "$out/sta/$part/sta.log" 2>&1 || {
      echo "synth: $build $top timing of $part failed, see $out/sta/$part/sta.log" >&2
      exit 1
    }
  done
  echo "synth: $build $top done ($(($(date +%s) - start)) s)"
done
