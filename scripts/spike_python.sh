#!/bin/sh
# Prints the path of the first Python on PATH that runs and that the wheels of
# the spike package serve (CPython 3.10 to 3.12). A name on PATH may be a
# version manager's shim that exits with an error, so each one is run, not
# only looked up. Exits 1, naming the ones it tried, where none serves.
for python in python3.12 python3.11 python3.10 python3; do
  if "$python" -c 'import sys; sys.exit(not (3, 10) <= sys.version_info[:2] <= (3, 12))' \
       > /dev/null 2>&1; then
    command -v "$python"
    exit 0
  fi
done
echo "no python3.12, python3.11, python3.10 or python3 of CPython 3.10 to 3.12 runs from PATH" >&2
exit 1
