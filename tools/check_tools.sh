#!/usr/bin/env bash
# Fails when one of the flow's tools is missing, and prints the versions in use.
set -euo pipefail
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
poppy --version
gatesyn --version
