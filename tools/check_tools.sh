#!/usr/bin/env bash
# Check that the simulator, synthesis, equivalence and router commands are present
set -u
status=0
for tool in poppy gatesyn eqcheck laypnr; do
  if command -v "$tool" >/dev/null; then
    echo "found $tool"
  else
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
