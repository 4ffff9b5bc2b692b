#!/usr/bin/env bash
# Equivalence proof of one mutant with eqy: the unmutated RTL (gold/) against the mutant's copy
# (gate/), with the committed configuration tests/olive_sync/mutants/ID.eqy, whose [gold] and
# [gate] scripts read gold/*.sv and gate/*.sv (read_slang --ignore-assertions -D SYNTHESIS).
# Fails when the config, the copy or eqy is missing, and on any verdict but a proof.
#   prove_equivalent.sh ID BUILD [CONFIG]
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
id=$1
build=$2
config=${3:-$here/$id.eqy}
command -v eqy >/dev/null 2>&1 || { echo "FAIL: eqy not found"; exit 1; }
[ -f "$config" ] || { echo "FAIL: no equivalence config $config"; exit 1; }
copy=$build/mutants/$id/src/rtl/olive_sync
[ -d "$copy" ] || { echo "FAIL: no mutant copy $copy (run the mutant first)"; exit 1; }
work=$build/mutants/$id/eqy
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp "$root"/rtl/olive_sync/*.sv "$work/gold/"
cp "$copy"/*.sv "$work/gate/"
config=$(cd "$(dirname "$config")" && pwd)/$(basename "$config")
(cd "$work" && eqy -f "$config" -d run) >"$work/eqy.log" 2>&1
rc=$?
tail -5 "$work/eqy.log"
[ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log" || {
  echo "FAIL: $id not proved equivalent (log $work/eqy.log)"
  exit 1
}
echo "PROVED $id equivalent"
