#!/usr/bin/env bash
# Adaptive goodput against every fixed mode at each BER, run side by side, printed as one table.
# Settings: PARAMS, SIM, SEED, BURSTS (A's bursts measured after its first), JOBS, TABLE_ONLY.
# A miss fails unless doc/known_issues.rst lists it as "- ``adapt`` ... BER x".
set -uo pipefail
cd "$(dirname "$0")/../.."

PARAMS=${PARAMS:-default}
SIM=${SIM:-sim}
SEED=${SEED:-1}
BURSTS=${BURSTS:-20}
JOBS=${JOBS:-$(nproc)}
BERS="1e-6 1e-5 1e-4 1e-3"
MODES="0 1 2 3 4"
OUT=build/adapt/$SIM-$PARAMS
mkdir -p "$OUT"

# TABLE_ONLY=1 prints the table of the last runs
if [ -z "${TABLE_ONLY:-}" ]; then
  rm -f "$OUT"/*.result
  for ber in $BERS; do
    for mode in $MODES; do
      echo "$ber $mode"
    done
  done | xargs -P "$JOBS" -n 2 sh -c '
    SIM='"$SIM"' PARAMS='"$PARAMS"' SEED='"$SEED"' TEST=adapt_goodput BER=$0 FEC=$1 \
      PLUSARGS=+BURSTS='"$BURSTS"' LOG_TAG=-fec$1-ber$0 dv/scripts/run_test.sh > "'"$OUT"'/$0-$1.result" 2>&1'
fi

# Goodput in Gbps from bytes delivered and cycles at 384 MHz
rate() {
  awk -v b="$1" -v c="$2" 'BEGIN { if (c > 0) printf "%.2f", b * 8 * 384 / (c * 1000); else print "-" }'
}

status=0
printf '\nAdaptation goodput, %s build, seed %s, %s bursts after the first, Gbps\n\n' "$PARAMS" "$SEED" "$BURSTS"
printf '%-6s %8s %12s %12s %12s %9s %12s %7s  %s\n' BER off "RS(255,249)" "RS(255,239)" "RS(255,223)" adaptive \
  "best fixed" ratio result
for ber in $BERS; do
  row=()
  best=0
  bad=0
  for mode in $MODES; do
    f=$OUT/$ber-$mode.result
    line=$(grep -E '^ADAPT GOODPUT ' "$f" 2>/dev/null | tail -1)
    if ! grep -qE '^PASS ' "$f" 2>/dev/null || [ -z "$line" ]; then
      row+=("failed")
      bad=1
      echo "run failed: fec $mode ber $ber, see $f" >&2
      continue
    fi
    bytes=$(echo "$line" | awk '{ for (i = 1; i < NF; i++) if ($i == "bytes") print $(i + 1) }')
    cyc=$(echo "$line" | awk '{ for (i = 1; i < NF; i++) if ($i == "cycles") print $(i + 1) }')
    g=$(rate "$bytes" "$cyc")
    row+=("$g")
    if [ "$mode" -lt 4 ] && awk -v g="$g" -v b="$best" 'BEGIN { exit !(g > b) }'; then
      best=$g
    fi
  done
  if [ "$bad" -ne 0 ]; then
    ratio="-"
    result="not measured"
    status=1
  else
    ratio=$(awk -v a="${row[4]}" -v b="$best" 'BEGIN { printf "%.1f", (b > 0 ? 100 * a / b : 0) }')
    if awk -v r="$ratio" 'BEGIN { exit !(r >= 95.0) }'; then
      result="met"
    elif grep -qE "^- \`\`adapt\`\` .*BER $ber\b" doc/known_issues.rst 2>/dev/null; then
      result="missed (listed known issue)"
    else
      result="missed"
      status=1
    fi
  fi
  printf '%-6s %8s %12s %12s %12s %9s %12s %6s%%  %s\n' "$ber" "${row[0]}" "${row[1]}" "${row[2]}" "${row[3]}" \
    "${row[4]}" "$best" "$ratio" "$result"
done

printf '\nModes of the adaptive bursts with fragments after the first (0 off, 1 RS(255,249), 2 RS(255,239), 3 RS(255,223))\n'
for ber in $BERS; do
  modes=$(grep -E '^ADAPT GOODPUT ' "$OUT/$ber-4.result" 2>/dev/null | tail -1 | sed 's/.* modes *//')
  printf '%-6s %s\n' "$ber" "${modes:-none}"
done
printf '\nTarget: adaptive at least 95 %% of the best fixed mode at every BER. Logs in build/dv/%s-%s/adapt_goodput-*\n' \
  "$SIM" "$PARAMS"
exit $status
