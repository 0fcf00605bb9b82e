#!/usr/bin/env bash
# Fail when a tool that the checks call is missing
set -u
status=0
for tool in verilator slang poppy gatesyn eqy yosys sby yosys-abc yices-smt2 bitwuzla timeout; do
  if command -v "$tool" >/dev/null 2>&1; then
    echo "tools: found $tool"
  else
    echo "tools: required tool '$tool' not found" >&2
    status=1
  fi
done
exit $status
