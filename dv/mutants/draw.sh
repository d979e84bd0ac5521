#!/usr/bin/env bash
# Draws the mutant lines into dv/mutants/mutants.tsv: dv/mutants/draw.sh [--add N RANDOM_SOURCE [UNIT ...]]
# The first draw takes 30 lines with the committed random source dv/mutants/draw.rand. A table that
# exists is never redrawn; a later draw appends N rows with a new random source of its own.
# UNIT patterns after the source restrict a later draw to the units they match, shell style and
# quoted (dv/mutants/draw.sh --add 10 dv/mutants/draw5.rand 'harq_*'); the unit and class shares are
# then taken over those units only.
# dv/mutants/draw.sh --new-source PHRASE FILE writes a random source from a phrase (64 KiB of AES-CTR).
set -euo pipefail
cd "$(dirname "$0")/../.."

out=build/mut
mkdir -p "$out"

case "${1:-}" in
  --new-source)
    [ ! -e "$3" ] || { echo "draw: $3 exists" >&2; exit 2; }
    # openssl stops on a broken pipe once head has its bytes, so only the length is checked
    openssl enc -aes-256-ctr -pass "pass:$2" -nosalt -pbkdf2 < /dev/zero 2> /dev/null | head -c 65536 > "$3" || true
    [ "$(wc -c < "$3")" -eq 65536 ] || { echo "draw: random source $3 short" >&2; exit 2; }
    exit 0
    ;;
  --add)
    count="$2"
    source="$3"
    shift 3
    units=("$@")
    [ -f dv/mutants/mutants.tsv ] || { echo "draw: no table to add to" >&2; exit 2; }
    ;;
  "")
    count=30
    source=dv/mutants/draw.rand
    units=()
    if [ -f dv/mutants/mutants.tsv ]; then
      echo "draw: dv/mutants/mutants.tsv exists; later draws only add rows (--add N SOURCE)" >&2
      exit 2
    fi
    ;;
  *)
    echo "usage: draw.sh [--add N RANDOM_SOURCE [UNIT ...] | --new-source PHRASE FILE]" >&2
    exit 2
    ;;
esac

[ -f "$source" ] || { echo "draw: random source $source missing" >&2; exit 2; }

# CANDIDATES, ONE SHUFFLE
python3 dv/mutants/mutants.py candidates "${units[@]}" > "$out/candidates.tsv"
[ -s "$out/candidates.tsv" ] || { echo "draw: no candidate line in units ${units[*]}" >&2; exit 2; }
shuf --random-source="$source" "$out/candidates.tsv" > "$out/shuffled.tsv"
python3 dv/mutants/mutants.py pick "$count" < "$out/shuffled.tsv"

echo "draw: $(wc -l < "$out/candidates.tsv") candidate lines, $count drawn into dv/mutants/mutants.tsv"
cut -f2,5 dv/mutants/mutants.tsv | grep -v '^#' | tail -n +2 | sort | uniq -c
