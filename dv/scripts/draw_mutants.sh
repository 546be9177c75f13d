#!/usr/bin/env bash
# The drawing of the mutation campaign (dv/mutants/mutants.tsv): every candidate logic line of
# rtl/**/*.v (dv/scripts/mutant_lines.py list), shuffled by shuf with a random source made from
# the seed (AES-256-CTR of a zero stream keyed by the seed, the seeded source that the GNU
# coreutils manual gives: `yes <seed>` as a source repeats one byte pattern and leaves most of
# the list in file order), the first N kept, then the pick rule of mutant_lines.py in drawing
# order (15 control and 15 data lines). Usage: bash dv/scripts/draw_mutants.sh SEED N
set -u
cd "$(dirname "$0")/../.." || exit 2
seed="${1:?seed}"
n="${2:?number of candidates to draw}"
seeded_random() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}
python3 dv/scripts/mutant_lines.py list \
  | shuf -n "$n" --random-source=<(seeded_random "$seed") \
  | python3 dv/scripts/mutant_lines.py pick 15 15
