#!/usr/bin/env bash
# =============================================================================
# check_tools.sh : confirms the team's tools are installed
# =============================================================================
set -euo pipefail
for tool in poppy gatesyn laypnr eqcheck; do
  command -v "$tool" >/dev/null || { echo "required tool missing: $tool" >&2; exit 1; }
done
