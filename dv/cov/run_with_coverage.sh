#!/bin/sh
# Runs one test with a coverage file of its own, named by test and seed
for arg in "$@"; do
  case $arg in
    +TEST=*) test=${arg#+TEST=} ;;
    +SEED=*) seed=${arg#+SEED=} ;;
  esac
done
exec "$COV_BIN" "$@" "+verilator+coverage+file+$COV_DIR/$test.$seed.dat"
