#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one-line RTL faults into the mutant table
# ============================================================================
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/table.rst

# The uplink draw takes every file except the iterative-only ones. With
# --iterative it takes exactly the logic of the iterative build: the
# iterative-only files whole, and the lines of the shared files that only
# the iterative build runs.
# With --changed REV it takes only the lines added or changed since REV, in
# the files of either build.
mode=uplink
since=
if [ "${1:-}" = --iterative ]; then
  mode=iterative
  shift
elif [ "${1:-}" = --changed ]; then
  mode=changed
  since=$2
  shift 2
fi
count=${1:-30}
seed=${2:-1}
per_unit=${3:-4}

iterative_only="ms_top_iterative.v ms_llr_apri.v ms_llr_apri_in.v ms_llr_apri_unpack.v
                ms_rot_spill.v ms_pack_stream.v"
iterative_parts="ms_rot.v ms_rot_issue.v ms_dma_wr.v"

# Test that should catch a fault of each unit
unit_test() {
  if [ "$mode" = iterative ]; then
    case $1 in
      rot | dma) echo iter_spill_reload ;;
      *)         echo iter_decoder_stalls ;;
    esac
    return
  fi
  if [ "$mode" = changed ]; then
    case $1 in
      jobq) echo jobq_uplink ;;
      *)    echo top_permute_mix ;;
    esac
    return
  fi
  case $1 in
    regs) echo top_apb ;;
    jobq) echo top_b2b_rings ;;
    dma)  echo top_pages ;;
    tile) echo top_noise_per_rb ;;
    sqrd) echo top_corners ;;
    rot)  echo top_corners ;;
    span) echo top_sweep_n2 ;;
    llr)  echo top_corners ;;
    pack) echo top_noise_per_rb ;;
    *)    echo top_read_error ;;
  esac
}

# ----------------------------------------------------------------------------
# Candidates: file, line, operator and class of every line an operator fits
# ----------------------------------------------------------------------------
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in "$root"/rtl/ms_*.v; do
  name=$(basename "$file")
  take=all
  if [ "$mode" = changed ]; then
    :
  elif [[ " $(echo $iterative_only) " == *" $name "* ]]; then
    [ "$mode" = uplink ] && continue
  elif [ "$mode" = iterative ]; then
    [[ " $iterative_parts " == *" $name "* ]] || continue
    take=parts
  fi

  # In a shared file, a line belongs to the iterative build when it sits in
  # an ITERATIVE generate block, names the spill, reload or a-priori logic,
  # or continues a statement that does. The else arm of such a block is the
  # uplink build's and is left out.
  awk -v file="rtl/$name" -v take="$take" '
    BEGIN { block = -1 }
    take == "parts" {
      code = $0
      sub(/[[:space:]]*\/\/.*$/, "", code)
      match($0, /^[ \t]*/)
      inside = continued
      if (block >= 0) {
        if (RLENGTH == block && code ~ /^[ \t]*end/) {
          block = -1
          uplink = code ~ /else begin/
          if (uplink) block = RLENGTH
          next
        }
        if (uplink) next
        inside = 1
      } else if (code ~ /^[ \t]*if \(ITERATIVE != 0\) begin/) {
        block = RLENGTH
        uplink = 0
        next
      }
      if (tolower(code) ~ /iterative|apri|reload|spill/) inside = 1
      continued = inside && code ~ /[-+&|^?:,(=~<>][ \t]*$/
      if (!inside) next
    }
    /^[[:space:]]*(\/\/|localparam|parameter|input|output|module|genvar|`|wire[[:space:]]|reg[[:space:]])/ { next }
    /for \(/ { next }
    {
      line = $0
      sub(/[[:space:]]*\/\/.*$/, "", line)
      if (line ~ /if \(.*\)( begin)?[[:space:]]*$/) print file "\t" NR "\tinvert\tcontrol"
      if (line ~ / (==|!=) /)                         print file "\t" NR "\tequal\tcontrol"
      if (line ~ / (&&|\|\|) /)                       print file "\t" NR "\tlogic\tcontrol"
      if (line ~ / (<|>=|>) /)                        print file "\t" NR "\tcompare\tcontrol"
      if (line ~ /<= 1'"'"'b[01];/)                   print file "\t" NR "\tflag\tcontrol"
      if (line ~ / (\+|-) / && line ~ /=/)            print file "\t" NR "\tsign\tdata"
      if (line ~ /[0-9]+'"'"'d[0-9]+/ && line ~ /=/)  print file "\t" NR "\tconstant\tdata"
      if (line ~ / (&|\||\^) /)                       print file "\t" NR "\tbitwise\tdata"
      if (line ~ /(>>|<<) [0-9]+/)                    print file "\t" NR "\tshift\tdata"
      if (line ~ / \+ [A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])?[;)]/) print file "\t" NR "\tdrop\tdata"
    }' "$file" >> "$candidates"
done

# Keep only the lines that the diff since the given revision adds
if [ "$mode" = changed ]; then
  changed=$(mktemp)
  (cd "$root" && git diff -U0 "$since" -- 'rtl/ms_*.v') | awk '
    /^\+\+\+ b\// { file = substr($0, 7); next }
    /^@@/ {
      split($3, range, ",")
      start = substr(range[1], 2) + 0
      count = (range[2] == "") ? 1 : range[2] + 0
      for (i = 0; i < count; i++) print file "\t" start + i
    }' > "$changed"
  awk -F '\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } keep[$1 "\t" $2]' \
    "$changed" "$candidates" > "$candidates.keep"
  mv "$candidates.keep" "$candidates"
  rm -f "$changed"
fi

# ----------------------------------------------------------------------------
# Draw: half control, half data, at most per_unit faults of a class per unit
# ----------------------------------------------------------------------------
next_id=1
if [ -f "$table" ]; then
  last=$(grep -oE '^   \* - M[0-9]+' "$table" | tail -1 | grep -oE '[0-9]+' || true)
  next_id=$(( ${last:-0} + 1 ))
fi

rows=$(mktemp)
declare -A taken drawn
half=$(( count / 2 ))
for class in control data; do
  want=$half
  [ "$class" = data ] && want=$(( count - half ))
  taken=()
  got=0
  while IFS=$'\t' read -r file line op cls; do
    [ "$got" -ge "$want" ] && break
    unit=$(basename "$file" .v | cut -d_ -f2)
    key="$class:$unit"
    [ "${taken[$key]:-0}" -ge "$per_unit" ] && continue
    [ -n "${drawn[$file:$line]:-}" ] && continue
    if [ -f "$table" ] && grep -qxF "     - $file:$line" "$table"; then continue; fi
    old=$(sed -n "${line}p" "$root/$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')

    # The runner finds a moved line by its text, so the text must be unique
    # in its file and not already in the table
    [ "$(grep -cxF -- "$old" <(sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' "$root/$file"))" = 1 ] || continue
    if [ -f "$table" ] && grep -qF -- "     - \`\`$old\`\`" "$table"; then continue; fi
    new=$("$here/mutate.pl" "$op" "$old")
    [ "$old" = "$new" ] && continue
    taken[$key]=$(( ${taken[$key]:-0} + 1 ))
    drawn[$file:$line]=1
    got=$(( got + 1 ))
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$class" "$file:$line" "$op" "$old" "$new" \
      "$(unit_test "$unit")" >> "$rows"
  done < <(grep -P "\t$class\$" "$candidates" | shuf --random-source=<(yes "$seed"))
done

# ----------------------------------------------------------------------------
# Table, appended to an existing one
# ----------------------------------------------------------------------------
if [ ! -f "$table" ]; then
  cat > "$table" <<'HEAD'
==================================================
muleshoe-lsd Mutants, Deliberate Faults in the RTL
==================================================

1 Faults
========

Each row is a one-line fault planted on purpose in a copy of the RTL by
dv/mutants/run.sh, with the test that must fail on it. These are deliberate
test bugs and never part of the product. Rows were drawn by
dv/mutants/draw.sh, half in control logic. A row leaves the table only when
its fault does not build or its line is gone, and later draws only add rows.
The faults are listed in the following table.

.. list-table::
   :header-rows: 1

   * - ID
     - Unit
     - Class
     - Location
     - Operator
     - Old text
     - New text
     - Test
HEAD
fi

# New rows go after the last row of the list-table, ahead of the waivers
formatted=$(mktemp)
id=$next_id
while IFS=$'\t' read -r unit class location op old new test; do
  printf '   * - M%02d\n     - %s\n     - %s\n     - %s\n     - %s\n     - ``%s``\n     - ``%s``\n     - %s\n' \
    "$id" "$unit" "$class" "$location" "$op" "$old" "$new" "$test" >> "$formatted"
  printf 'M%02d %-5s %-7s %-26s %-8s %s\n    -> %s\n' "$id" "$unit" "$class" "$location" "$op" "$old" "$new"
  id=$(( id + 1 ))
done < "$rows"

last=$(grep -n '^     - ' "$table" | tail -1 | cut -d: -f1)
awk -v last="${last:-0}" -v rows="$formatted" '
  { print }
  NR == last { while ((getline row < rows) > 0) print row }
  END { if (last == 0) while ((getline row < rows) > 0) print row }' "$table" > "$table.new"
mv "$table.new" "$table"
rm -f "$rows" "$formatted"
