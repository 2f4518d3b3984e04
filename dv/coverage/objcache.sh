#!/bin/sh
# Compiler wrapper of the coverage builds. Every build compiles the same runtime sources of
# Verilator's own include folder, the only sources named by an absolute path, with the same
# command. Their objects are compiled once into IKR_OBJCACHE and copied from there, under a key of
# the command and the source. The model's own sources are always compiled.
previous=
output=
for word in "$@"; do
  [ "$previous" = -o ] && output=$word
  previous=$word
done
source=$previous

case "$source" in
  /*.cpp) [ -n "$IKR_OBJCACHE" ] && [ -n "$output" ] || exec "$@" ;;
  *) exec "$@" ;;
esac

key=$IKR_OBJCACHE/$({ printf '%s\n' "$@"; cat "$source"; } | sha256sum | cut -c1-32).o
if [ -f "$key" ]; then
  exec cp "$key" "$output"
fi
"$@" || exit
mkdir -p "$IKR_OBJCACHE"
cp "$output" "$key.$$" && mv "$key.$$" "$key"
