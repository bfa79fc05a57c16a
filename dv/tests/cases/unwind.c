volatile int sink;
static void *jump_buffer[5];

__attribute__((noinline)) static void dive(int n)
{
  if (n == 0)
    __builtin_longjmp(jump_buffer, 1);
  sink = n;
  dive(n - 1);
  __asm__ volatile("" ::: "memory");
  sink = -n;
}

__attribute__((noinline)) static int climb(int n)
{
  if (n == 0)
    return 0;
  int r = climb(n - 1);
  __asm__ volatile("" ::: "memory");
  return r + 1;
}

__attribute__((noinline)) static int unwind_once(int frames)
{
  if (__builtin_setjmp(jump_buffer) == 0) {
    dive(frames);
    return -1;
  }
  return climb(frames);
}

int main(void)
{
  int total = 0;

  for (int round = 0; round < 6; round++)
    total += unwind_once(8 + 4 * round);
  return total != 8 + 12 + 16 + 20 + 24 + 28;
}
