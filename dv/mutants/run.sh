#!/usr/bin/env bash
# ============================================================================
# run.sh : run every mutant of the table against its test
# ============================================================================
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/table.rst}
work=${MUTANT_BUILD:-$root/build/mutants}
jobs=${MUTANT_JOBS:-2}
waiver_limit=2

# Rows of the fault list-table as tab-separated fields
rows() {
  awk '
    /^   \* - M[0-9]+$/ { if (n == 8) print row; row = $3; n = 1; next }
    n >= 1 && n < 8 && /^     - / {
      field = substr($0, 8)
      if (field ~ /^``.*``$/) field = substr(field, 3, length(field) - 4)
      row = row "\t" field
      n++
    }
    END { if (n == 8) print row }' "$table"
}

# IDs listed in the waiver table, each with a reason
waivers() {
  awk '
    /^2 Waivers/ { on = 1 }
    on && /^M[0-9]+ +[^ ]/ { print $1 }' "$table"
}

trim() {
  sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//'
}

copy_repo() {
  rm -rf "$1" && mkdir -p "$1"
  cp -r "$root/Makefile" "$root/rtl" "$root/dv" "$root/tools" "$1/"
  [ -d "$root/sw" ] && cp -r "$root/sw" "$1/"
  return 0
}

# Elaborates every build whose list holds the file, so that a fault that
# does not build is told apart from a kill. A shared file is elaborated in
# both builds, because its iterative parts are generated only in one.
builds() {
  local build listed=0
  for build in uplink iterative; do
    grep -qx "${2#rtl/}" "$1/rtl/$build.f" || continue
    listed=1
    (cd "$1" && slang --quiet --top "ms_top_$build" -F "rtl/$build.f") >> "$1/elab.log" 2>&1 || return 1
  done
  [ "$listed" = 1 ]
}

run_test() {
  make -C "$1/dv" BUILD="$1/build" "$1/build/tests/sim/$2/result" > "$1/make.log" 2>&1
  cat "$1/build/tests/sim/$2/result" 2> /dev/null || echo "FAIL no result"
}

# A run counts only if the testbench started, which shows as a line of
# its own output. A simulator build error prints only diagnostics of the
# form "file:line: error: ..." or "tool: note: ...".
started() {
  awk '/^[^[:space:]]/ && !/^[^[:space:]]+: (error|warning|note)[: ]/ { found = 1 }
       END { exit !found }' "$1/build/tests/sim/$2/sim.log" 2> /dev/null
}

# A test that fails without a fault can kill nothing
baseline() {
  local dir=$work/baseline/$1
  copy_repo "$dir"
  echo "$1 $(run_test "$dir" "$1")"
}

# ----------------------------------------------------------------------------
# Equivalence proof of one fault
# ----------------------------------------------------------------------------
# proofs/<id>.eqy reads the unchanged RTL from gold/ and the faulty copy from
# gate/ of its run folder.
prove() {
  local id=$1 dir=$2 location=$3 config=$here/proofs/$1.eqy proof=$2/proof
  if [ ! -f "$config" ]; then
    echo "$id SURVIVED   $location (no proof script)"
    return
  fi
  rm -rf "$proof" && mkdir -p "$proof/gold" "$proof/gate"
  cp -r "$root/rtl" "$proof/gold/" && cp -r "$dir/rtl" "$proof/gate/"
  cp "$config" "$proof/$id.eqy"
  (cd "$proof" && timeout --kill-after=10 "${MUTANT_PROOF_TIMEOUT:-2400}" \
     eqy -j "${MUTANT_PROOF_JOBS:-2}" -f "$id.eqy" > eqy.log 2>&1)
  if [ $? = 0 ] && grep -q 'Successfully proved designs equivalent' "$proof/eqy.log"; then
    echo "$id PROVED     $location (eqy)"
  else
    echo "$id SURVIVED   $location (no proof of equivalence, see $proof/eqy.log)"
  fi
}

# ----------------------------------------------------------------------------
# One mutant: copy, apply, build, run, judge
# ----------------------------------------------------------------------------
one() {
  local id=$1 unit class location op old new test
  IFS=$'\t' read -r id unit class location op old new test < <(rows | awk -v id="$id" -F'\t' '$1 == id')
  local dir=$work/$id file=${location%%:*} line=${location##*:} verdict

  # The line may have moved since the draw, and an exact unique match still counts
  if [ "$(sed -n "${line}p" "$root/$file" | trim)" != "$old" ]; then
    line=$(awk -v old="$old" '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) } t == old { print NR }' "$root/$file")
    if [ "$(echo "$line" | grep -c .)" != 1 ]; then
      echo "$id GONE       $location"
      return
    fi
  fi

  if [ "$test" = waived ]; then
    if waivers | grep -qx "$id"; then
      echo "$id WAIVED     $location"
    else
      echo "$id SURVIVED   $location (waived without a reason)"
    fi
    return
  fi
  if [ "$test" != eqy ] && ! grep -qx "$test PASS" "$work/baseline.txt"; then
    echo "$id UNTESTED   $location $test (fails without the fault)"
    return
  fi

  copy_repo "$dir"
  awk -v n="$line" -v new="$new" 'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new } { print }' \
    "$dir/$file" > "$dir/mutant.v" && mv "$dir/mutant.v" "$dir/$file"

  # An equivalent fault is proved by eqy against the unchanged RTL, and only
  # a completed proof of equivalence counts
  if [ "$test" = eqy ]; then
    prove "$id" "$dir" "$location"
    return
  fi
  if ! builds "$dir" "$file"; then
    echo "$id NO-BUILD   $location"
    return
  fi

  # A wall-clock time-out is no kill, but the testbench's cycle watchdog is
  verdict=$(run_test "$dir" "$test")
  if [ "$verdict" = PASS ]; then
    echo "$id SURVIVED   $location $test"
  elif [ "$verdict" = "FAIL time-out" ]; then
    echo "$id TIMED-OUT  $location $test"
  elif ! started "$dir" "$test"; then
    echo "$id NO-BUILD   $location $test (the test did not start)"
  else
    echo "$id KILLED     $location $test ($verdict)"
  fi
}

case "${1:-}" in
  --one) one "$2"; exit 0 ;;
  --baseline) baseline "$2"; exit 0 ;;
esac

# ----------------------------------------------------------------------------
# All rows, or the IDs given
# ----------------------------------------------------------------------------
mkdir -p "$work"
if [ $# -gt 0 ]; then ids=("$@"); else mapfile -t ids < <(rows | cut -f1); fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "no mutants in $table"
  exit 1
fi
export MUTANT_TABLE=$table MUTANT_BUILD=$work
rows | awk -F'\t' '$8 != "waived" && $8 != "eqy" { print $8 }' | sort -u | xargs -r -P "$jobs" -n 1 "$0" --baseline > "$work/baseline.txt"
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -n 1 "$0" --one | sort | tee "$work/summary.txt"
grep -v ' PASS$' "$work/baseline.txt" | sed 's/^/baseline failed: /'

count() {
  grep -c " $1 " "$work/summary.txt"
}
killed=$(count KILLED)
waived=$(count WAIVED)
proved=$(count PROVED)
control=$(rows | awk -F'\t' '$3 == "control"' | wc -l)
echo "mutants: ${#ids[@]} run of $(rows | wc -l) rows ($control control), $killed killed, $proved proved equivalent, $waived waived," \
  "$(count SURVIVED) survived, $(count TIMED-OUT) timed out, $(count UNTESTED) untested, $(count NO-BUILD) not built," \
  "$(count GONE) gone"
if [ $(( killed + proved + waived )) -ne ${#ids[@]} ] || [ "$waived" -gt "$waiver_limit" ]; then
  [ "$waived" -gt "$waiver_limit" ] && echo "more than $waiver_limit waivers"
  exit 1
fi
