#!/bin/sh
# =============================================================================
# cxx_large.sh : compiles very large generated sources without optimization
# =============================================================================
# Verilator inlines every top-level test into one coroutine of some 18 MB of
# C++, which GCC takes over ten minutes to optimize. A source that is, or
# includes, a file over 4 MB is therefore compiled at -O0. The compiler and
# its arguments follow, as Verilator's makefile gives them to OBJCACHE.
large=0
for arg; do
  case $arg in
    *.cpp)
      [ -f "$arg" ] || continue
      folder=$(dirname "$arg")
      for source in "$arg" $(sed -n 's/^#include "\(.*\.cpp\)"$/\1/p' "$arg"); do
        [ -f "$source" ] || source="$folder/$source"
        if [ -f "$source" ] && [ "$(wc -c < "$source")" -gt 4000000 ]; then large=1; fi
      done
      ;;
  esac
done
# the precompiled header was built at the higher level, so the header itself
# is included instead
if [ $large = 1 ]; then
  for arg; do
    shift
    case $arg in
      -O1 | -O2 | -O3 | -Os) set -- "$@" -O0 ;;
      *__pch.h.fast | *__pch.h.slow) set -- "$@" "${arg%.*}" ;;
      *) set -- "$@" "$arg" ;;
    esac
  done
fi
exec "$@"
