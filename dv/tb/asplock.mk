# FALSE LOSS OF LOCK AFTER AN ASPERITY AND STEPS IN ITS TAIL
# Written by dv/tb/gen_asplock.py into the top-level suite.
TOP_TESTS += asperity_lock_spread asperity_tail_step asperity_tail_step_blw_off

# asperity_lock_spread (apb checks erased): four of the 15 sectors drawn at
# data symbols 380 to 920 (lock02332, lock02346, lock02369 and lock02371)
# post loss of lock after the asperity and erase the rest of the sector
# from the recovery point on (2,080 to 2,456 bits, every one right).
# lock02369 also strays 0.128 UI from its settled phase with 4 tentative
# errors after the recovery point. The cause is the swing rule's window
# after an asperity: its count reaches 16 inside the window from decision
# errors that the baseline offset left in the tail, and the rule declares
# at the first judged error after the window. The test sees only the
# status, the erasures and the recovery monitor. The 40 sectors spread
# over the data recover with no loss of lock.
# asperity_tail_step (unerased) and asperity_tail_step_blw_off (unerased):
# a step early in the swing rule's window after an asperity is declared
# only when the window closes, which is past the 65-beat reach of the
# erasures. With the baseline loop on, step00122 (+0.35 UI, 482 symbols
# after the asperity starts) and step00660 (+0.5 UI, 464 symbols after)
# deliver 3 wrong bits unerased each. With the
# baseline loop off and its window of 96 used errors, every one of the 8
# step sectors delivers 63 to 101 wrong bits unerased. The control sectors
# of both tests meet the recovery target with no loss of lock.
TOP_KNOWN_FAIL += asperity_lock_spread:apb asperity_lock_spread:checks asperity_lock_spread:erased \
	asperity_tail_step:unerased asperity_tail_step_blw_off:unerased
