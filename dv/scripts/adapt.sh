#!/usr/bin/env bash
# Adaptive goodput against every fixed mode at each BER, run side by side, printed as one table.
# Settings: PARAMS, SIM, SEED, BURSTS (A's bursts measured after its first), JOBS, TABLE_ONLY, and
# RUN_BERS and RUN_MODES to rerun some cells only and keep the others' earlier results.
# A miss fails unless doc/known_issues.rst lists it as "- ``adapt`` ... BER x" under "Targets and
# checks not yet met or not yet run".
set -uo pipefail
cd "$(dirname "$0")/../.."

PARAMS=${PARAMS:-default}
SIM=${SIM:-sim}
SEED=${SEED:-1}
BURSTS=${BURSTS:-20}
JOBS=${JOBS:-$(nproc)}
BERS="1e-6 1e-5 1e-4 1e-3"
MODES="0 1 2 3 4"
RUN_BERS=${RUN_BERS:-$BERS}
RUN_MODES=${RUN_MODES:-$MODES}
OUT=build/adapt/$SIM-$PARAMS
mkdir -p "$OUT"

# TABLE_ONLY=1 prints the table of the last runs
if [ -z "${TABLE_ONLY:-}" ]; then
  for ber in $RUN_BERS; do
    for mode in $RUN_MODES; do
      rm -f "$OUT/$ber-$mode.result"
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
    elif awk -v section="Targets and checks not yet met or not yet run" -f dv/scripts/known_section.awk \
      doc/known_issues.rst 2>/dev/null | grep -qE "^- \`\`adapt\`\` .*BER $ber\b"; then
      result="missed (listed known issue)"
    else
      result="missed"
      status=1
    fi
  fi
  printf '%-6s %8s %12s %12s %12s %9s %12s %6s%%  %s\n' "$ber" "${row[0]}" "${row[1]}" "${row[2]}" "${row[3]}" \
    "${row[4]}" "$best" "$ratio" "$result"
done

# Goodput model of each fixed mode: code rate, the exchange's air time and the fragment failure
# rate from the binomial law of symbol errors; the settings are those of adapt_goodput
depth=$(sed -n "s/^PARAMS_${PARAMS}[[:space:]]*:=.*IRS_DEPTH=\([0-9]*\).*/\1/p" Makefile)
buf=$(sed -n "s/^PARAMS_${PARAMS}[[:space:]]*:=.*BUF_BYTES=\([0-9]*\).*/\1/p" Makefile)
model() {
  awk -v ber="$1" -v mode="$2" -v depth="$depth" -v buf="$buf" 'BEGIN {
    burst = (buf >= 2097152) ? 1048576 : buf / 4
    slots = int((burst - 44 - 32) / 1060)
    region = 44 + slots * 1060 + 32
    k = (mode == 1) ? 249 : (mode == 2) ? 239 : 223
    t = (255 - k) / 2
    block = (mode == 0) ? 4096 : depth * k
    blocks = int((region + block - 1) / block)
    beats = 1 + 4 * depth * blocks + 1 + 4 * depth
    cycles = 2 * 727 + 2 * 384 + beats * 196608 / 128000
    if (mode == 0) f = 1 - (1 - ber) ^ (8 * 1028)
    else {
      p = 1 - (1 - ber) ^ 8
      term = (1 - p) ^ 255
      tail = 0
      for (x = 0; x <= 255; x++) {
        if (x > t) tail += term
        term = term * (255 - x) / (x + 1) * p / (1 - p)
      }
      s = 1059 / block
      f = (1 - s) * (1 - (1 - tail) ^ depth) + s * (1 - (1 - tail) ^ (2 * depth))
    }
    printf "%.2f", slots * 1024 * 4532 / 4536 * (1 - f) * 8 * 384 / (cycles * 1000)
  }'
}

printf '\nGoodput model of the fixed modes and measured share of it\n\n'
printf '%-6s %16s %16s %16s %16s\n' BER off "RS(255,249)" "RS(255,239)" "RS(255,223)"
for ber in $BERS; do
  line=$(printf '%-6s' "$ber")
  for mode in 0 1 2 3; do
    m=$(model "$ber" "$mode")
    l=$(grep -E '^ADAPT GOODPUT ' "$OUT/$ber-$mode.result" 2>/dev/null | tail -1)
    if [ -n "$l" ] && grep -qE '^PASS ' "$OUT/$ber-$mode.result"; then
      b=$(echo "$l" | awk '{ for (i = 1; i < NF; i++) if ($i == "bytes") print $(i + 1) }')
      c=$(echo "$l" | awk '{ for (i = 1; i < NF; i++) if ($i == "cycles") print $(i + 1) }')
      share=$(awk -v g="$(rate "$b" "$c")" -v m="$m" 'BEGIN { if (m > 0) printf "%.1f%%", 100 * g / m; else print "-" }')
    else
      share="-"
    fi
    line="$line $(printf '%9s %6s' "$m" "$share")"
  done
  echo "$line"
done

printf '\nModes of the adaptive bursts with fragments after the first (0 off, 1 RS(255,249), 2 RS(255,239), 3 RS(255,223))\n'
for ber in $BERS; do
  modes=$(grep -E '^ADAPT GOODPUT ' "$OUT/$ber-4.result" 2>/dev/null | tail -1 | sed 's/.* modes *//')
  printf '%-6s %s\n' "$ber" "${modes:-none}"
done
printf '\nTarget: adaptive at least 95 %% of the best fixed mode at every BER. Logs in build/dv/%s-%s/adapt_goodput-*\n' \
  "$SIM" "$PARAMS"
exit $status
