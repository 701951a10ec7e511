import sys
print("check_layout: not written yet")
sys.exit(1)
