#!/usr/bin/env bash
# File list check
set -u
cd "$(dirname "$0")/.."

status=0

# Every listed file exists
for list in rtl/rsc_large.f rtl/rsc_small.f dv/chk.f dv/models/models.f; do
  while read -r path; do
    case "$path" in ''|'#'*|-*|+*) continue ;; esac
    if [ ! -f "$path" ]; then
      echo "FAIL: $list names missing file $path"
      status=1
    fi
  done < "$list"
done

# Every RTL source is in both builds, checkers only in the checker list
for path in rtl/*.sv; do
  case "$path" in
    *_chk.sv)
      grep -qx "$path" dv/chk.f || { echo "FAIL: $path is not listed in dv/chk.f"; status=1; }
      if grep -qx "$path" rtl/rsc_large.f rtl/rsc_small.f; then
        echo "FAIL: checker $path belongs in dv/chk.f, not in an RTL list"
        status=1
      fi
      ;;
    *)
      for list in rtl/rsc_large.f rtl/rsc_small.f; do
        grep -qx "$path" "$list" || { echo "FAIL: $path is not listed in $list"; status=1; }
      done
      ;;
  esac
done
for path in $(find dv -name '*_chk.sv' | sort); do
  grep -qx "$path" dv/chk.f || { echo "FAIL: $path is not listed in dv/chk.f"; status=1; }
done

if [ $status -eq 0 ]; then
  echo "file lists: every RTL and checker file is listed"
fi
exit $status
