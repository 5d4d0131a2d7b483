#!/usr/bin/env bash
# along-track input and reference of one stripe
set -euo pipefail
python=$1
bands=$2
level=$3
seed=$4
stem=$5
model=dv/model/dwt_ref.py

"$python" "$model" --bands "$bands" --level "$level" --gen "$seed" --out "$stem.gen"
"$python" "$model" --bands "$bands" --level "$level" --stage spectral --in "$stem.gen" --out "$stem.spectral"
"$python" "$model" --bands "$bands" --level "$level" --stage cross --in "$stem.spectral" --out "$stem.in"
"$python" "$model" --bands "$bands" --level "$level" --stage along --in "$stem.in" --out "$stem.ref"
rm -f "$stem.gen" "$stem.spectral"
