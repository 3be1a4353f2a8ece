#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
out=build/mutants
mode=${1:-all}
ids=" ${*:2} "
time_limit=${MUTANT_TIMEOUT:-900}

# ONE MUTANT
# Outcomes: killed, survived, time-out, no build, line gone, no test, and test
# failing, where the test fails without the fault. Only a test that passes on
# the tree and fails with the fault counts as a kill.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id
  rm -rf "$dir" && mkdir -p "$dir/tree"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$dir/tree" -xf -

  if [[ $test == - ]]; then
    echo "no test" > "$dir/outcome"
    return
  fi
  if ! grep -qx "PASS $test" "$out/baseline.txt"; then
    echo "test failing" > "$dir/outcome"
    return
  fi
  if ! OLD=$old NEW=$new LINE=$line perl -e '
      open my $in, "<", $ARGV[0] or die "$ARGV[0]: $!\n";
      my @lines = <$in>;
      my $code = sub { (my $text = $_[0]) =~ s{//.*}{}s; $text =~ s/^\s+|\s+$//g; $text };
      my @found = grep { $code->($lines[$_]) eq $ENV{OLD} } 0 .. $#lines;
      my ($index) = grep { $_ == $ENV{LINE} - 1 } @found;
      $index //= @found == 1 ? $found[0] : die "line gone\n";
      $lines[$index] =~ /^(\s*)/;
      $lines[$index] = "$1$ENV{NEW}\n";
      open my $out, ">", $ARGV[0] or die;
      print $out @lines;
    ' "$dir/tree/$file" 2> "$dir/apply.log"; then
    echo "line gone" > "$dir/outcome"
    return
  fi

  timeout "$((2 * time_limit))" make -C "$dir/tree" --no-print-directory test-one TEST="$test" \
    TEST_TIMEOUT="$time_limit" > "$dir/test.log" 2>&1 && status=0 || status=$?
  if (( status == 0 )); then
    echo "survived" > "$dir/outcome"
  elif (( status == 124 )) || grep -q "^FAIL $test time-out" "$dir/test.log"; then
    echo "time-out" > "$dir/outcome"
  elif grep -q "^FAIL $test build error" "$dir/test.log"; then
    echo "no build" > "$dir/outcome"
  else
    echo "killed" > "$dir/outcome"
  fi
}

# ROWS
[[ -f $table ]] || { echo "FAIL $table is missing"; exit 1; }
mkdir -p "$out"
# Mode ids runs only the rows named after it (run.sh ids m40 m41).
awk -F '\t' -v mode="$mode" -v ids="$ids" '
  /^#/ || $1 == "id" { next }
  NF != 10 { print "bad row " NR > "/dev/stderr"; bad = 1; next }
  mode == "all" || (mode == "ci" && $10 == "yes") || (mode == "ids" && index(ids, " " $1 " ")) { print }
  END { exit bad }
' "$table" > "$out/rows.tsv"
if [[ ! -s $out/rows.tsv ]]; then
  echo "no mutant rows in $mode yet"
  echo "0 killed, 0 not killed"
  exit 0
fi

# COMPILER CACHE
# A unit test compiles and runs in one step in the simulator, in each copy as in
# make test. A top-level test builds a compiled model, and every copy compiles
# it through the tree's own cache, so a mutant recompiles only the files that
# its changed line reaches.
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}

# BASELINE
# Each named test first runs unchanged in this tree. Unit tests have a folder
# each and run side by side. Top-level tests share their harness folders, so
# they run one after another.
cut -f 9 "$out/rows.tsv" | grep -vx -- - | sort -u > "$out/tests.txt"
export time_limit
baseline() {
  timeout "$((2 * time_limit))" make --no-print-directory -s test-one TEST="$1" \
    TEST_TIMEOUT="$time_limit" 2> /dev/null
}
export -f baseline
{
  while read -r test; do
    [[ -f dv/unit/$test/tb.f || -f dv/unit/$test.f ]] && echo "$test"
  done < "$out/tests.txt" | xargs -P "${JOBS:-$(nproc)}" -I {} bash -c 'baseline "$@"' baseline {}
  while read -r test; do
    [[ -f dv/unit/$test/tb.f || -f dv/unit/$test.f ]] || baseline "$test"
  done < "$out/tests.txt"
} | grep -E '^(PASS|FAIL) ' > "$out/baseline.txt" || true

# RUN
export -f run_one
export out time_limit
while IFS=$'\t' read -r id file line kind operator old new unit test in_ci; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done < "$out/rows.tsv" | xargs -0 -n 6 -P "${JOBS:-$(nproc)}" bash -c 'run_one "$@"' run_one

# REPORT
killed=0
missed=0
while IFS=$'\t' read -r id file line kind operator old new unit test in_ci; do
  outcome=$(cat "$out/$id/outcome" 2> /dev/null || echo "no outcome")
  printf '%-4s %-13s %-22s %s:%s %s\n' "$id" "$outcome" "$test" "$file" "$line" "$operator"
  if [[ $outcome == killed ]]; then killed=$((killed + 1)); else missed=$((missed + 1)); fi
done < "$out/rows.tsv"
echo "$killed killed, $missed not killed"
(( missed == 0 ))
