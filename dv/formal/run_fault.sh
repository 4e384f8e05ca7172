#!/usr/bin/env bash
# Runs one planted fault of dv/formal/faults.list (make formal-faults): copies rtl/common
# and dv/formal to build/formal/faults/<name>/, replaces the fault's old text (which must
# occur exactly once) by its new text in the copy of the cell, and runs the fault's .sby
# there. Exits 0 only when the proof fails with a FAIL status (an assertion violated, no
# task in error) and a violated assertion is one of the expected properties.
# Argument: the fault name. Run from the repository root.
set -uo pipefail

name=${1:?usage: run_fault.sh <fault name>}
list=dv/formal/faults.list
dir=build/formal/faults/$name
sby_cmd=${SBY:-sby}

found=0 sby='' file='' old='' new='' expect=''
while IFS= read -r line || [ -n "$line" ]; do
  read -r key rest <<< "$line"
  if [ "$key" = fault ]; then
    read -r fault_name fault_sby <<< "$rest"
    if [ "$fault_name" = "$name" ]; then
      found=1
      sby=$fault_sby
    elif [ $found -eq 1 ]; then
      break
    fi
  elif [ $found -eq 1 ]; then
    case $key in
      file) file=$rest ;;
      old) old=$rest ;;
      new) new=$rest ;;
      expect) expect=$rest ;;
    esac
  fi
done < "$list"

if [ $found -eq 0 ] || [ -z "$sby" ] || [ -z "$file" ] || [ -z "$old" ] || [ -z "$expect" ]; then
  echo "$list: fault $name missing or incomplete"
  exit 1
fi

rm -rf "$dir"
mkdir -p "$dir/rtl" "$dir/dv"
cp -r rtl/common "$dir/rtl/" && cp -r dv/formal "$dir/dv/" || exit 1

text=$(< "$dir/$file") || exit 1
if [[ $text != *"$old"* ]] || [[ ${text#*"$old"} == *"$old"* ]]; then
  echo "$file: the old text does not occur exactly once: $old"
  exit 1
fi
printf '%s\n' "${text/"$old"/"$new"}" > "$dir/$file"
echo "fault $name in $dir/$file:"
diff "$file" "$dir/$file"

(cd "$dir" && "$sby_cmd" -f --sequential --prefix run "dv/formal/$sby.sby")
rc=$?
if [ $rc -ne 2 ]; then
  echo "fault $name: sby exit status $rc, not 2 (FAIL): the fault was not shown"
  exit 1
fi
failed=$(sed -n 's/.*failed assertion \([^ ]*\) at .*/\1/p' "$dir"/run_*/logfile.txt | sort -u)
echo "violated: $(tr '\n' ' ' <<< "$failed")"
for p in $expect; do
  if grep -Eq "(^|\.)$p\$" <<< "$failed"; then
    echo "fault $name: caught by $p"
    exit 0
  fi
done
echo "fault $name: none of the expected properties ($expect) was violated"
exit 1
