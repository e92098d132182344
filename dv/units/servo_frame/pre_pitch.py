"""PRE of the servo frame case 'pitch'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "pitch"]
    frame_case.main()
