#!/usr/bin/env bash
# Check that the house tools are installed
set -u
missing=0
for tool in gatesyn poppy; do
  if command -v "$tool" > /dev/null; then
    echo "tools: found $tool"
  else
    echo "tools: missing $tool"
    missing=1
  fi
done
exit "$missing"
