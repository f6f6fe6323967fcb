#!/usr/bin/env bash
# Check that every flow tool is on PATH
set -u
missing=0
for tool in poppy gatesyn verilator slang /usr/bin/python3 make c++ perl git cksum timeout; do
  if command -v "$tool" > /dev/null; then
    echo "tool $tool: $(command -v "$tool")"
  else
    echo "tool $tool: missing"
    missing=1
  fi
done
exit $missing
