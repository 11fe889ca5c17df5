#!/bin/sh
# Write a copy of a model with some of its constants changed
#
# usage: configure.sh MODEL OUTPUT [NAME=VALUE ...]

set -eu
model=$1
output=$2
shift 2

cp "$model" "$output"
for setting in "$@"; do
  name=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $name: " "$output"; then
    echo "error: $model has no constant $name"
    exit 1
  fi
  sed -i "s/^\(  $name:\).*/\1 $value;/" "$output"
  echo "model: $(basename "$output" .m) sets $name = $value"
done
