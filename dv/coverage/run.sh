#!/bin/bash
# Runs one test binary in a fresh folder, keeping its log and coverage file: run.sh FOLDER BINARY ARGUMENTS...
set -u -o pipefail
folder=$1
shift
rm -rf "$folder"
mkdir -p "$folder"
echo "run $(basename "$(dirname "$folder")")/$(basename "$folder"): $*"
if ! (cd "$folder" && "$@") 2>&1 | tee "$folder/run.log"; then
    echo "FAIL $folder: $*"
    exit 1
fi
if ! ls "$folder"/*.dat > /dev/null 2>&1; then
    echo "FAIL $folder: the run wrote no coverage file"
    exit 1
fi
