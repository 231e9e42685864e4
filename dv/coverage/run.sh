#!/bin/sh
# Runs one test binary in a fresh folder with its log: run.sh FOLDER BINARY ARGUMENTS...
set -u
folder=$1
shift
rm -rf "$folder"
mkdir -p "$folder"
echo "coverage run $(basename "$folder")"
if ! (cd "$folder" && "$@") > "$folder/run.log" 2>&1; then
    tail -20 "$folder/run.log"
    echo "FAIL $folder: $*"
    exit 1
fi
if ! ls "$folder"/*.dat > /dev/null 2>&1; then
    echo "FAIL $folder: the run wrote no coverage file"
    exit 1
fi
