#!/usr/bin/env bash
set -u

name=default
seed=1
for arg in "$@"; do
  case "$arg" in
    +TEST=*) name=${arg#+TEST=} ;;
    +SEED=*) seed=${arg#+SEED=} ;;
  esac
done

# one data file per test, because tests run side by side
mkdir -p "$COVERAGE_DIR"
exec "$COVERAGE_SIM" "$@" "+verilator+coverage+file+$COVERAGE_DIR/${name}_${seed}.dat"
