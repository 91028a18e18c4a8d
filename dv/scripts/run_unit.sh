#!/usr/bin/env bash
# usage: run_unit.sh DIR, from the repository root
# A unit makefile either includes tools/tools.mk from the root or finds it relative to its own folder.
set -eu
dir=$1
if grep -qE '^include +tools/tools\.mk' "$dir/Makefile"; then
  exec env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u BUILD_DIR make -f "$dir/Makefile" test
else
  exec env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u BUILD_DIR make -C "$dir" test
fi
