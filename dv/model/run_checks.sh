#!/usr/bin/env bash
# Model self-tests, float reference accuracy and the generated files being up to date
set -u
export PYTHONDONTWRITEBYTECODE=1
model=$(cd "$(dirname "$0")" && pwd)
cases="$model/../tests/cases"
scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT
failed=0

python3 "$model/test_model.py" || failed=1
python3 "$model/float_ref.py" || failed=1

# Generated files must match their generators. The coefficient sets come first, because the
# recorded sequences are written with the committed coef_default.txt.
python3 "$model/design_coefficients.py" --out "$scratch" > /dev/null || failed=1
for file in "$cases"/coef_*.txt; do
  name=$(basename "$file")
  if ! cmp -s "$file" "$scratch/$name"; then
    echo "$name differs from design_coefficients.py"
    failed=1
  fi
done
for file in "$scratch"/coef_*.txt; do
  name=$(basename "$file")
  if [ ! -e "$cases/$name" ]; then
    echo "$name is designed but missing from the cases folder"
    failed=1
  fi
done
cp "$cases/coef_default.txt" "$scratch/"
python3 "$model/gen_cases.py" --out "$scratch" > /dev/null || failed=1
for file in "$cases"/*.txt; do
  name=$(basename "$file")
  case "$name" in coef_*) continue ;; esac
  if ! cmp -s "$file" "$scratch/$name"; then
    echo "$name differs from gen_cases.py"
    failed=1
  fi
done

if [ "$failed" -eq 0 ]; then
  echo "1 passed, 0 failed"
else
  echo "0 passed, 1 failed"
fi
exit "$failed"
