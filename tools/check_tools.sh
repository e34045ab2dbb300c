#!/usr/bin/env bash
# Fail early when a tool of the flow is missing
set -u
status=0
for tool in poppy gatesyn verilator_coverage; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
