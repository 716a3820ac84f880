#!/usr/bin/env python3
"""Write the booker package with its segmented adders as plain sums."""

import re
import sys

# Replace only functions that guard_window/arith proves equal to these bodies for every input
PLAIN = {
    "fine_add": "    return a + b + fine_t'(carry_in);\n",
    "bt_sum": "    return a + b;\n",
    "bt_difference": "    return a - b;\n",
    "fine_time_difference": "    return bt_to_fine(time_value) - fine_t'(duration);\n",
    "fine_time_sum": "    return bt_to_fine(time_value) + fine_t'(duration);\n",
    "fine_time_words_sum": ("    return bt_to_fine(time_value) + fine_t'(words.sum) + "
                            "fine_t'(words.carry);\n"),
}


def main():
    text = open(sys.argv[1]).read()
    for name, body in PLAIN.items():
        pattern = re.compile(r"(  function automatic \w+ " + name + r"\([^;]*\);\n)(.*?)(  endfunction\n)",
                             re.S)
        found = pattern.findall(text)
        if len(found) != 1:
            sys.exit(f"plain adders: function {name} found {len(found)} times, expected once")
        text = pattern.sub(lambda match: match.group(1) + body + match.group(3), text)
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
