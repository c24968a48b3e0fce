#!/bin/sh
# ============================================================================
# run.sh : equivalence proofs for surviving mutants
# ============================================================================
# Arguments are mutant ids. With none, every m<id>.eqy in this folder is run.

set -eu

cd "$(dirname "$0")/../../.."
proofs=dv/mutants/eqy
table=dv/mutants/table.tsv
work=build/eqy

if [ "$#" -eq 0 ]; then
    set -- $(ls "$proofs" | sed -n 's/^m\([0-9]*\)\.eqy$/\1/p' | sort -n)
fi

failures=0
for id in "$@"; do
    # Gate copy of the mutated file
    file=$(awk -F '\t' -v id="$id" '$1 == id { print $4 }' "$table")
    if [ -z "$file" ] || [ ! -f "$proofs/m$id.eqy" ]; then
        echo "mutant $id: no table row or no proof"
        failures=$((failures + 1))
        continue
    fi
    gate=$work/m$id/gate/$(basename "$file")
    mkdir -p "$work/m$id/gate"
    awk -F '\t' -v id="$id" '$1 == id { print $5; print $6; print $7 }' "$table" > "$work/m$id/row"
    awk 'NR == FNR { row[FNR] = $0; next }
         FNR == row[1] {
             at = index($0, row[2])
             if (at == 0) { print "line " FNR " does not hold the old text" > "/dev/stderr"; exit 1 }
             $0 = substr($0, 1, at - 1) row[3] substr($0, at + length(row[2]))
         }
         { print }' "$work/m$id/row" "$file" > "$gate"

    # Unit file list with the gate copy in place of the original
    list=$(grep -lx "$file" "$(dirname "$file")"/*.f)
    sed "s#^$file\$#$gate#" "$list" > "$work/m$id/gate.f"

    # Proof
    if eqy -f -j 2 -d "$work/m$id/eqy" "$proofs/m$id.eqy" > "$work/m$id/eqy.log" 2>&1; then
        verdict=PASS
    else
        verdict=ERROR
        for result in FAIL UNKNOWN TIMEOUT; do
            [ -e "$work/m$id/eqy/$result" ] && verdict=$result
        done
        failures=$((failures + 1))
    fi
    echo "mutant $id $file:$(sed -n 1p "$work/m$id/row") $verdict"
done

exit $((failures > 0))
