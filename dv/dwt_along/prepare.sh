#!/usr/bin/env bash
# along-track input and references of one stripe
set -euo pipefail
python=$1
bands=$2
level=$3
seed=$4
stem=$5
filter=${6:-53}
model=dv/model/dwt_ref.py
common=(--bands "$bands" --level "$level" --filter "$filter")

"$python" "$model" "${common[@]}" --gen "$seed" --out "$stem.gen"
"$python" "$model" "${common[@]}" --stage spectral --in "$stem.gen" --out "$stem.spectral"
"$python" "$model" "${common[@]}" --stage cross --in "$stem.spectral" --out "$stem.in"
"$python" "$model" "${common[@]}" --stage along --in "$stem.in" --out "$stem.ref"
if [ "$filter" = 97 ]; then
  "$python" "$model" "${common[@]}" --stage along --float --in "$stem.in" --out "$stem.float"
  "$python" "$model" "${common[@]}" --stage along --tolerance --in "$stem.in" >"$stem.tol"
fi
rm -f "$stem.gen" "$stem.spectral"
