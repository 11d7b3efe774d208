#!/usr/bin/env bash
# Refuse to run without the vendor tools
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
