#!/bin/sh
# Model vector writer for test generation commands
#
# Arguments may be given as usual or joined by commas into one word
# (vectors.sh siso,--mode=inner,--out=DIR), for command fields that allow no spaces.
here=$(dirname "$0")
if [ $# -eq 1 ]; then
    set -- $(echo "$1" | tr ',' ' ')
fi
PYTHONPATH="$here${PYTHONPATH:+:$PYTHONPATH}" exec python3 -m rsc_model.vectors "$@"
