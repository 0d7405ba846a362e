#!/usr/bin/env bash
# Verilator output cleanup
set -eu
[ -d "$1" ] || { echo "bal_tidy: no folder $1"; exit 1; }

# Delete objects, libraries and precompiled headers once the binary is linked
# Running needs none of them, and they take most of the folder (each
# precompiled header about 90 MB). A later build makes them again, the objects
# from the compiler cache.
find "$1" -type f \( -name '*.o' -o -name '*.a' -o -name '*.gch' \) -delete
