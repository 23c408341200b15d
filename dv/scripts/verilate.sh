#!/usr/bin/env bash
# usage: verilate.sh obj_dir top_module verilator_argument...
# Builds obj_dir/sim and writes its wall, user and system seconds to obj_dir/time.
set -euo pipefail

obj=$1
top=$2
shift 2

mkdir -p "$obj"

# Under make the compile draws on make's job server, so the builds and runs of one make call
# never hold more than its -j together. The caller's variable overrides stay out of the
# generated makefile.
jobs=(-j "${BUILD_JOBS:-4}")
if [[ ${MAKEFLAGS:-} == *jobserver-auth* ]]; then
  jobs=()
  export MAKEFLAGS=${MAKEFLAGS%% -- *}
  unset MAKEOVERRIDES
fi

# A testbench process with its tasks inlined can become one coroutine of 100,000 lines, which
# takes gcc many minutes at -Os but little of the run time. Files holding such a coroutine are
# compiled at -O0. They read the plain header, because the precompiled one is built at -Os and
# gcc refuses it, and private keeps their settings off that shared header.
unoptimized() {
  awk '
    FNR == 1 { start = 0 }
    /^VlCoroutine .*___eval_initial__.*\) \{$/ { start = FNR; next }
    /^}$/ && start { if (FNR - start > 20000) print FILENAME; start = 0 }
  ' "$obj"/*.cpp | sort -u | while read -r file; do
    echo "$(basename "$file" .cpp).o: private OPT_FAST := -O0"
    echo "$(basename "$file" .cpp).o: private VK_PCH_I_FAST := \$(CFG_CXXFLAGS_PCH_I) \$(VK_PCH_H)"
  done
}

# SIM_OPT sets the optimization level of every file but the coroutines above, for builds that
# run only briefly. It goes into the included makefile, so the settings of those files still win.
levels() {
  if [[ -n ${SIM_OPT:-} ]]; then
    printf '%s := %s\n' OPT_FAST "$SIM_OPT" OPT_SLOW "$SIM_OPT" OPT_GLOBAL "$SIM_OPT"
  fi
}

# SIM_SPLIT splits Verilator's output into files of about that many statements, so a change to
# one module leaves most files as they were for ccache
split=()
if [[ -n ${SIM_SPLIT:-} ]]; then
  split=(--output-split "$SIM_SPLIT")
fi

# The cache sits in the build folder, because CI runs with an empty HOME. The sloppiness lets
# ccache serve files that read the precompiled header.
settings=()
pch=()
if command -v ccache >/dev/null; then
  settings+=(OBJCACHE=ccache)
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}

  # With one level for all files the two precompiled headers are the same compile. gcc writes
  # them with different bytes, so the fast one is built first and the slow one then comes from
  # the cache, or the files that read the fast one would never hit.
  if [[ -n ${SIM_OPT:-} ]]; then
    pch=("V${top}__pch.h.fast.gch")
  fi
fi

TIMEFORMAT='%R %U %S'
{
  time {
    verilator --cc --exe --main --timing --Mdir "$obj" -o sim --top-module "$top" "$@" "${split[@]}"
    {
      levels
      unoptimized
    } >"$obj/unoptimized.mk"
    if ((${#pch[@]})); then
      make --no-print-directory -C "$obj" -f "V$top.mk" -f unoptimized.mk "${settings[@]}" "${pch[@]}"
    fi
    make --no-print-directory -C "$obj" -f "V$top.mk" -f unoptimized.mk "${jobs[@]}" \
      "${settings[@]}"
  } 2>&1
} 2>"$obj/time.raw"
read -r wall user sys < <(tail -n 1 "$obj/time.raw")
echo "build $wall $user $sys" >"$obj/time"
rm -f "$obj/time.raw"
