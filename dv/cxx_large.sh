#!/bin/sh
# =============================================================================
# cxx_large.sh : compiles the generated C++ of the Verilator models
# =============================================================================
# The compiler and its arguments follow, as Verilator's makefile gives them
# to OBJCACHE.

# -----------------------------------------------------------------------------
# Run-time library, compiled once a run
# -----------------------------------------------------------------------------
# Every model of a run compiles the same run-time sources with the same
# arguments. Where RUNTIME_CACHE names a folder, each object is compiled
# once, under a lock, and copied from there. The runner empties the folder
# at its start, so an object never outlives the Verilator it came from.
runtime=""
target=""
previous=""
for arg; do
  case $arg in
    */include/verilated*.cpp) runtime=$arg ;;
  esac
  [ "$previous" = "-o" ] && target=$arg
  previous=$arg
done
if [ -n "$RUNTIME_CACHE" ] && [ -n "$runtime" ] && [ -n "$target" ]; then
  mkdir -p "$RUNTIME_CACHE" || exit 1
  key=$(printf '%s\n' "$@" | cksum | cut -d' ' -f1)
  object="$RUNTIME_CACHE/$(basename "$runtime" .cpp)_$key.o"
  exec 9> "$object.lock"
  flock 9 || exit 1
  if [ ! -f "$object" ]; then
    "$@" || exit 1
    cp "$target" "$object.part" && mv "$object.part" "$object" || exit 1
  else
    cp "$object" "$target" || exit 1
  fi
  exit 0
fi

# -----------------------------------------------------------------------------
# Very large sources at -O0
# -----------------------------------------------------------------------------
# Verilator inlines every top-level test into one coroutine of some 18 MB of
# C++, which GCC takes over ten minutes to optimize. A source that is, or
# includes, a file over 4 MB is therefore compiled at -O0.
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
