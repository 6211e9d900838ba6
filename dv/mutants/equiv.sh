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
cat > "$work/proof.eqy" <<EQY
[gold]
read_slang -D SYNTHESIS $root/rtl/lul_pkg.sv $prims $work/gold.sv --top $top
prep -top $top
async2sync

[gate]
read_slang -D SYNTHESIS $root/rtl/lul_pkg.sv $prims $copy/$file --top $top
prep -top $top
async2sync

[strategy sat]
use sat
depth 5
EQY
cd "$work" && eqy -f proof.eqy > proof.log 2>&1
