#!/usr/bin/env bash
# Top-level testbench with coverage, one data file per test and seed
set -euo pipefail

name=smoke
seed=1
for arg in "$@"; do
  case $arg in
    +TEST=*) name=${arg#+TEST=} ;;
    +SEED=*) seed=${arg#+SEED=} ;;
  esac
done
exec "${COV_TOP_BIN:?}" "$@" +verilator+coverage+file+"${COV_DATA:?}/top.$name.$seed.dat"
