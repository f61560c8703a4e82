#!/usr/bin/env bash
# merges the coverage data of the last top-level and unit runs and checks the target
set -uo pipefail
cd "$(dirname "$0")/.."
BUILD=${BUILD:-build}
out=$BUILD/coverage
target=90
exclusions=dv/coverage/exclusions.txt
mkdir -p "$out"
rm -f "$out"/*.dat "$out"/*.txt

passed=0
failed=0
known=0

verdict() {
  local check=$1
  local ok=$2
  local detail=$3
  if [[ $ok == 1 ]]; then
    passed=$((passed + 1))
    echo "PASS $check: $detail"
  elif grep -q "^coverage $check " dv/known_issues.txt; then
    known=$((known + 1))
    echo "KNOWN FAIL $check: $detail"
  else
    failed=$((failed + 1))
    echo "FAIL $check: $detail"
  fi
}

finish() {
  [[ $known -gt 0 ]] && echo "$known known failures, listed in dv/known_issues.txt"
  echo "$passed passed, $failed failed"
  [[ $failed -eq 0 ]]
  exit
}

# data of the last runs
shopt -s nullglob
data=("$BUILD"/top/cov/*.dat "$BUILD"/unit/*/cov/*.dat)
if [[ ${#data[@]} -eq 0 ]]; then
  verdict data 0 "no coverage data under $BUILD, run the tests with COVERAGE=1"
  finish
fi
echo "coverage data: ${#data[@]} files"
if ! verilator_coverage --write "$out/all.dat" "${data[@]}" >"$out/merge.log" 2>&1; then
  verdict data 0 "verilator_coverage could not merge the data, see $out/merge.log"
  finish
fi

# source lines named by the exclusions, as file and line
: >"$out/excluded_lines.txt"
stale=0
while IFS='|' read -r file text reason; do
  file=$(echo "$file" | xargs)
  text=$(echo "$text" | sed 's/^ *//; s/ *$//')
  [[ -z $file || $file == \#* ]] && continue
  if [[ -z $reason ]] || ! grep -nF -- "$text" "$file" >"$out/match.txt" 2>/dev/null; then
    echo "exclusion without a reason or matching line: $file | $text"
    stale=$((stale + 1))
    continue
  fi
  cut -d: -f1 "$out/match.txt" | sed "s|^|$file:|" >>"$out/excluded_lines.txt"
done <"$exclusions"
verdict exclusions "$((stale == 0))" "$(grep -vc '^\(#\|$\)' "$exclusions") lines in $exclusions, $stale stale"

# line and branch points of rtl/ outside rtl/chk, merged over instances and
# parameter sets, without the excluded lines
tr '\001' '\t' <"$out/all.dat" | awk -F'\t' -v excl="$out/excluded_lines.txt" '
  BEGIN { while ((getline line < excl) > 0) skip[line] = 1 }
  /^C / {
    file = ""; lineno = ""; type = ""
    for (i = 2; i <= NF; i++) {
      split($i, kv, "\002")
      if (kv[1] == "f") file = kv[2]
      if (kv[1] == "l") lineno = kv[2]
      if (kv[1] == "t") type = kv[2]
    }
    if (file !~ /^rtl\// || file ~ /^rtl\/chk\// || (type != "line" && type != "branch")) next
    if ((file ":" lineno) in skip) next
    gsub(/\th\002[^\t'\'']*/, "")
    sub(/__[^\t'\'']*/, "")
    print
  }' | tr '\t' '\001' >"$out/rtl_points.dat"
{
  echo "# SystemC::Coverage-3"
  cat "$out/rtl_points.dat"
} >"$out/rtl_raw.dat"
if ! verilator_coverage --write "$out/rtl.dat" "$out/rtl_raw.dat" >>"$out/merge.log" 2>&1; then
  verdict data 0 "verilator_coverage could not merge the rtl points, see $out/merge.log"
  finish
fi

summary() {
  verilator_coverage --report summary "$1" 2>/dev/null \
    | awk -v type="$2" '$1 == type { sub(/.*\(/, ""); sub(/\).*/, ""); gsub(/ /, ""); sub(/\//, " "); print; exit }'
}

figure() {
  awk -v part="$1" -v total="$2" 'BEGIN { printf "%.1f", total ? 100 * part / total : 0 }'
}

# per file
printf '%-28s %16s %16s\n' file lines branches
files=$(tr '\001\002' '\t=' <"$out/rtl.dat" | grep -ao $'\tf=[^\t]*' | cut -d= -f2 | sort -u)
for file in $files; do
  {
    echo "# SystemC::Coverage-3"
    grep -aF $'\001f\002'"$file"$'\001' "$out/rtl.dat"
  } >"$out/file.dat"
  read -r line_hit line_all < <(summary "$out/file.dat" line)
  read -r branch_hit branch_all < <(summary "$out/file.dat" branch)
  printf '%-28s %6s%% %4s/%-4s %6s%% %4s/%-4s\n' "${file#rtl/}" \
    "$(figure "${line_hit:-0}" "${line_all:-0}")" "${line_hit:-0}" "${line_all:-0}" \
    "$(figure "${branch_hit:-0}" "${branch_all:-0}")" "${branch_hit:-0}" "${branch_all:-0}"
done
rm -f "$out/file.dat" "$out/match.txt"

# whole rtl against the target
read -r line_hit line_all < <(summary "$out/rtl.dat" line)
read -r branch_hit branch_all < <(summary "$out/rtl.dat" branch)
for kind in line branch; do
  hit_name=${kind}_hit
  all_name=${kind}_all
  hit=${!hit_name:-0}
  all=${!all_name:-0}
  if [[ $all -eq 0 ]]; then
    verdict "$kind" 0 "no $kind points in the data"
    continue
  fi
  met=$(awk -v h="$hit" -v a="$all" -v t="$target" 'BEGIN { print (100 * h >= t * a) ? 1 : 0 }')
  verdict "$kind" "$met" "$(figure "$hit" "$all")% ($hit/$all) of the rtl, target $target%"
done

# cover points of rtl/chk/wtn_cover.sv by label
tr '\001' '\t' <"$out/all.dat" | awk -F'\t' '
  /^C / && /\tt\002user\t/ && /\tf\002rtl\/chk\/wtn_cover.sv\t/ {
    name = ""
    for (i = 2; i <= NF; i++) {
      split($i, kv, "\002")
      if (kv[1] == "o") name = kv[2]
    }
    count = $NF
    sub(/.* /, "", count)
    hits[name] += count
  }
  END { for (name in hits) print name, hits[name] }' | sort >"$out/cover_points.txt"
if [[ ! -s $out/cover_points.txt ]]; then
  verdict cover_points 0 "no cover point of rtl/chk/wtn_cover.sv in the data"
fi
while read -r point count; do
  verdict "$point" "$((count > 0))" "cover point hit $count times"
done <"$out/cover_points.txt"

finish
