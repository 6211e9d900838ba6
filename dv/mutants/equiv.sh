#!/usr/bin/env bash
# =============================================================================
# equiv.sh : proves a surviving mutant equal to its original module
# =============================================================================
# Usage: equiv.sh COPY FILE TOP, where COPY holds the mutated tree
set -euo pipefail
copy=$(realpath "$1") file=$2 top=$3
root=$(pwd)
work=$copy/equiv
rm -rf "$work"; mkdir -p "$work"
git -C "$root" show "HEAD:$file" > "$work/gold.sv"

# the primitives a unit instantiates, the mutated file left out
prims=$(ls "$root"/rtl/prim/*.sv | grep -v "/${file##*/}$" | tr '\n' ' ')

# Yosys's own equivalence commands, because a partitioned proof splits the
# carry-save trees of the activation unit into some ten thousand partitions.
# The unchanged cells pair up by structure, so only the mutated cone is proved.
cat > "$work/proof.ys" <<YS
read_slang -D SYNTHESIS $root/rtl/lul_pkg.sv $prims $work/gold.sv --top $top
prep -top $top
flatten
async2sync
rename $top gold
design -stash gold
read_slang -D SYNTHESIS $root/rtl/lul_pkg.sv $prims $copy/$file --top $top
prep -top $top
flatten
async2sync
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
YS
cd "$work" && yosys -q -l proof.log proof.ys > /dev/null 2>&1
