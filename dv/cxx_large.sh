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
source=""
previous=""
for arg; do
  case $arg in
    */include/verilated*.cpp) runtime=$arg ;;
    *.cpp) source=$arg ;;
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
# Verilator inlines every test of a testbench into one coroutine, about 26 MB
# of C++ for the top level and over 100 MB for the accumulator, which GCC
# takes over ten minutes to optimize. A source over 4 MB is therefore
# compiled at -O0 and without exception handling, which took a third of the
# time and 1.3 GB of the memory of the top-level compile. The models neither
# throw nor catch, so an exception from the library ends the run either way.
# A compile reads its source and the sources that it includes, two levels
# deep, because the one compile of a unit model includes group files, and
# these include the model files.
LARGE_BYTES=4000000

[ -n "$source" ] && [ -f "$source" ] || exec "$@"
folder=$(dirname "$source")

included() {
  sed -n 's/^#include "\(.*\.cpp\)"$/\1/p' "$1" | while read -r name; do
    [ -f "$name" ] || name="$folder/$name"
    [ -f "$name" ] && printf '%s\n' "$name"
  done
}

is_large() {
  [ "$(wc -c < "$1")" -gt $LARGE_BYTES ]
}

# every source of the compile
sources=$( { printf '%s\n' "$source"; for first in $(included "$source"); do
  printf '%s\n' "$first"; included "$first"; done; } )
large=0
for name in $sources; do
  if is_large "$name"; then large=1; fi
done
[ $large = 1 ] || exec "$@"

# the precompiled header was built at the higher level, so the header itself
# is included instead
for arg; do
  shift
  case $arg in
    -O1 | -O2 | -O3 | -Os) set -- "$@" -O0 ;;
    *__pch.h.fast | *__pch.h.slow) set -- "$@" "${arg%.*}" ;;
    *) set -- "$@" "$arg" ;;
  esac
done
exec "$@" -fno-exceptions
