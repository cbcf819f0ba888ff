#!/usr/bin/env bash
set -u

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
results=build/mutants/results.tsv
limit=${MUTANT_TIMEOUT:-900}

# the unmodified copy runs under the same flags, so that a kill never stands on a failing test
if [ "${1:-}" = --base ]; then
  test=${2:?usage: run.sh --base <test>}
  id=base-$test
  unit=-
  class=-
  operator=-
  file=
  results=build/mutants/baseline.tsv
else
  id=${1:?usage: run.sh <mutant id> | --base <test>}
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "$id: not in $table" >&2
    exit 2
  fi
  IFS=$'\t' read -r _ unit file line old new operator class test _ <<< "$row"
fi

# private tree, rtl copied and everything else shared
dir=build/mutants/$id
rm -rf "$dir"
mkdir -p "$dir"
cp -r rtl "$dir/rtl"
for entry in *; do
  case $entry in
    rtl | build) ;;
    *) ln -s "$PWD/$entry" "$dir/$entry" ;;
  esac
done

start=$SECONDS
record() {
  mkdir -p "$(dirname "$results")"
  touch "$results"
  flock "$results" printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
    "$id" "$unit" "$class" "$operator" "$test" "$1" "$((SECONDS - start))" "${line:-}" >> "$results"
  echo "$id $unit $test: $1"
  exit 0
}

# plant the fault
if [ -n "$file" ]; then
  # a line that only moved is followed, as long as its text is found exactly once
  matches=$(OLD=$old awk '{ sub(/^[ \t]+/, "") } $0 == ENVIRON["OLD"] { print NR }' "$dir/$file" 2> /dev/null)
  if ! printf '%s\n' "$matches" | grep -qx "$line"; then
    if [ -z "$matches" ] || [ "$(printf '%s\n' "$matches" | wc -l)" -ne 1 ]; then
      record line-gone
    fi
    echo "$id: line $line of $file has moved to $matches"
    line=$matches
  fi
  NEW=$new awk -v target="$line" \
    'NR == target { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next } { print }' \
    "$dir/$file" > "$dir/$file.mutant"
  mv "$dir/$file.mutant" "$dir/$file"
fi

# Lint warnings are not fatal here, because a fault that only trips a width warning must
# still reach the test, and the copy leaves out the coverage counters, which only slow it.
# Without the counters the model is small, so it is compiled as one file, which saves the
# two precompiled headers of a split build.
timeout --kill-after=30 "$limit" make -C "$dir" --no-print-directory \
  VERILATOR_WARNINGS=-Wno-fatal VERILATOR_BUILD_JOBS=1 CTC_COVERAGE=0 \
  VERILATOR_MAKE_FLAGS=VM_PARALLEL_BUILDS=0 "$test" > "$dir/make.log" 2>&1
status=$?

if [ -z "$file" ]; then
  [ "$status" -eq 0 ] && record pass
  record fail
elif [ "$status" -eq 0 ]; then
  # a survivor with an equivalence job counts only if eqy proves the copy equal to the product
  proof=dv/mutants/$id.eqy
  if [ -f "$proof" ]; then
    sed -e "s|@GOLD@|$PWD/rtl|g" -e "s|@GATE@|$PWD/$dir/rtl|g" "$proof" > "$dir/$id.eqy"
    if (cd "$dir" && timeout --kill-after=30 "$limit" eqy -f "$id.eqy" > eqy.log 2>&1); then
      record equivalent
    fi
  fi
  record survived
elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  record timeout
elif [ -f "$dir/build/results/$test.log" ]; then
  record killed
else
  record no-build
fi
