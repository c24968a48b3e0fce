#!/bin/sh
# ============================================================================
# run.sh : equivalence proofs for surviving mutants
# ============================================================================
# Arguments are mutant ids. With none, every row of the mutant table waived
# by eqy is run. With --planted first, the rows of dv/mutants/eqy_planted.tsv
# are run through the proofs that they name instead, and each must fail.

set -eu

cd "$(dirname "$0")/../../.."
proofs=dv/mutants/eqy
work=build/eqy

mode=mutant
table=dv/mutants/table.tsv
if [ "${1:-}" = "--planted" ]; then
    mode=planted
    table=dv/mutants/eqy_planted.tsv
    shift
fi

# Ids to run
if [ "$#" -eq 0 ]; then
    if [ "$mode" = planted ]; then
        set -- $(awk -F '\t' '!/^#/ && NF { print $1 }' "$table")
    else
        set -- $(awk -F '\t' '!/^#/ && $9 == "eqy" { print $1 }' "$table")
    fi
fi

# Row fields: proof id, file, line, old and new text
fields() {
    if [ "$mode" = planted ]; then
        awk -F '\t' -v id="$1" '$1 == id { print $2; print $3; print $4; print $5; print $6 }' "$table"
    else
        awk -F '\t' -v id="$1" '$1 == id { print $1; print $4; print $5; print $6; print $7 }' "$table"
    fi
}

failures=0
for id in "$@"; do
    row=$work/$id.row
    mkdir -p "$work"
    fields "$id" > "$row"
    proof=$(sed -n 1p "$row")
    file=$(sed -n 2p "$row")
    line=$(sed -n 3p "$row")
    if [ -z "$file" ] || [ ! -f "$proofs/m$proof.eqy" ]; then
        echo "$mode $id: no table row or no proof"
        failures=$((failures + 1))
        continue
    fi

    # Gate copies, one per reading of the mutated file
    rm -rf "$work/$mode$id"
    if ! readings=$(python3 "$proofs/gate.py" --file "$file" --line "$line" \
            --old "$(sed -n 4p "$row")" --new "$(sed -n 5p "$row")" --out "$work/$mode$id"); then
        echo "$mode $id $file:$line ERROR"
        failures=$((failures + 1))
        continue
    fi

    # Every reading is proved with the unit file list, the gate copy in place
    # of the original
    list=$(grep -lx "$file" "$(dirname "$file")"/*.f)
    proved=yes
    found=no
    undecided=no
    for reading in $readings; do
        folder=$work/$mode$id/$reading
        sed "s#^$file\$#$folder/$(basename "$file")#" "$list" > "$folder/gate.f"
        sed "s#@GATE_LIST@#$folder/gate.f#" "$proofs/m$proof.eqy" > "$folder/proof.eqy"
        if eqy -f -j 2 -d "$folder/eqy" "$folder/proof.eqy" > "$folder/eqy.log" 2>&1 &&
                [ -e "$folder/eqy/PASS" ]; then
            result=PASS
        else
            result=ERROR
            for status in FAIL UNKNOWN TIMEOUT; do
                [ -e "$folder/eqy/$status" ] && result=$status
            done
        fi
        echo "$mode $id $file:$line $reading reading $result"
        case $result in
            PASS) ;;
            FAIL) proved=no; found=yes ;;
            *) proved=no; undecided=yes ;;
        esac
    done

    # A mutant must be proved in every reading. A planted bug must fail in
    # some reading, and an undecided reading leaves it unjudged.
    if [ "$mode" = planted ]; then
        if [ "$found" = yes ] && [ "$undecided" = no ]; then
            echo "planted $id $file:$line FOUND"
        else
            echo "planted $id $file:$line MISSED"
            failures=$((failures + 1))
        fi
    else
        if [ "$proved" = yes ]; then
            echo "mutant $id $file:$line PASS"
        else
            echo "mutant $id $file:$line FAIL"
            failures=$((failures + 1))
        fi
    fi
done

exit $((failures > 0))
