#!/usr/bin/env bash
set -euo pipefail

out=$(realpath -m "$1")
jobs=${2:-4}
# BLOCK=att synthesizes the attention engine instead of the MXU.
block=${BLOCK:-mxu}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# SNAPSHOT
# The run works on its own copy of the sources, so later edits do not mix in.
rm -rf "$out/rtl" "$out/syn" "$out/net" "$out/time.txt"
mkdir -p "$out/lib" "$out/net"
cp -r rtl syn "$out/"
date '+%F %T' > "$out/snapshot.txt"
git log -1 --format='%H' >> "$out/snapshot.txt" 2>/dev/null || true
cd "$out"

# LIBRARIES
# Slow corner, RVT, as in the platform flow.
libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  zcat "$lib_dir/asap7sc7p5t_$name.lib.gz" > "lib/$name.lib"
  libs+=" $out/lib/$name.lib"
done
cp "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" lib/
export SYN_LIBS="$libs $out/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
export SYN_MACRO_LIBS="$lib_dir/fakeregfile_128x64.lib"

# ONE MODULE
# Arguments: top, modules mapped elsewhere, modules kept inside, endpoint groups.
# A leaf also leaves a timing model, which stands for it in the later runs.
map_module() {
  local top=$1
  local model=""
  SYN_TOP=$top SYN_BLACKBOXES=$2 SYN_KEEP=$3 SYN_OUT=net/$top \
    /usr/bin/time -f "$top synth %e s %M KB" -a -o time.txt \
    yosys -q -l "net/$top.log" -c syn/synth/synth.tcl > /dev/null
  [[ " $leaves " == *" $top "* ]] && model=net/$top.lib
  [ "$top" = "$block_top" ] && return
  STA_TOP=$top STA_NETLISTS=net/$top.v STA_OUT=net/$top STA_GROUPS=$4 STA_MODEL=$model \
    /usr/bin/time -f "$top sta %e s %M KB" -a -o time.txt \
    sta -no_init -exit syn/synth/sta.tcl > "net/$top.sta.log" 2>&1
}
export -f map_module

# BLOCK SETTINGS
# Each unit is mapped once with the repeated cells as black boxes, so every repeated
# module is synthesized a single time. A leaf line gives the module, the modules kept
# inside it and its endpoint groups.
if [[ $block == att ]]; then
  block_top=mxu_att_top
  export STA_SDC=syn/mxu_att.sdc STA_RESET_OUTPUTS=1
  # The engine's list with the RAM and clock-gate wrappers that map onto ASAP7 cells.
  sed -e 's|^rtl/mxu_ram_1r1w.sv$|syn/synth/mxu_ram_1r1w.sv|' \
    -e 's|^rtl/mxu_clkgate.sv$|syn/synth/mxu_clkgate.sv|' rtl/mxu_att.f > syn/synth/att_syn.f
  export SYN_FILES=syn/synth/att_syn.f
  export leaves="mxu_att_qk_cell mxu_att_pv_lane"
  leaf_lines='mxu_att_qk_cell "" "" ""
mxu_att_pv_lane "" "" ""'
  units="mxu_att_cmd mxu_att_walk mxu_att_mem mxu_att_kvb mxu_att_qk mxu_att_smx mxu_att_pv \
mxu_att_out mxu_att_csr"
  block_groups="qk_cell u_qk/*u_cell*/* pv_lane u_pv/*u_lane*/* cmd u_cmd/* walk u_walk/* \
mem u_mem/* kvb u_kvb/* qk u_qk/* smx u_smx/* pv u_pv/* out u_out/* csr u_csr/*"
else
  block_top=mxu_top
  export STA_SDC=syn/mxu.sdc
  export leaves="mxu_pe mxu_res_lane"
  leaf_lines='mxu_pe "" mxu_fpal "sum sum_r* carry carry_r* fpal u_fpal/*"
mxu_res_lane "" "" "cpa *1_r* add *2_r*"'
  units="mxu_seq mxu_trf mxu_unpk mxu_arr mxu_res mxu_ldst mxu_csr"
  block_groups="pe u_arr/*u_pe/* res_lane u_res/*u_lane/* res_tiles u_res/*u_ctile* \
seq u_seq/* ldst u_ldst/* trf u_trf/* unpk u_unpk/* res u_res/* csr u_csr/*"
fi
export block_top

# LEAF AND UNIT RUNS
echo "$leaf_lines" | xargs -P "$jobs" -L 1 bash -c 'map_module "$@"' map_module
STA_MODEL_LIBS=""
for leaf in $leaves; do
  STA_MODEL_LIBS+=" $out/net/$leaf.lib"
done
export STA_MODEL_LIBS
for unit in $units; do
  echo "$unit \"$leaves\" \"\" \"\""
done | xargs -P "$jobs" -L 1 bash -c 'map_module "$@"' map_module

# BLOCK
map_module "$block_top" "$units" "" ""
netlists=""
for unit in $units $block_top; do
  netlists+=" net/$unit.v"
done
STA_TOP=$block_top STA_NETLISTS=$netlists STA_OUT=block STA_GROUPS=$block_groups \
  /usr/bin/time -f "block sta %e s %M KB" -a -o time.txt \
  sta -no_init -exit syn/synth/sta.tcl > block.sta.log 2>&1
cat time.txt block.groups.txt
