volatile int sink;

__attribute__((noinline)) static int descend(int n)
{
  if (n == 0)
    return 0;
  int r = descend(n - 1);
  __asm__ volatile("" ::: "memory");
  return r + (n & 7);
}

__attribute__((noinline)) static int shallow(int n)
{
  int total = 0;
  for (int i = 0; i < n; i++)
    total += descend(i & 15);
  return total;
}

// Deeper than the small build's shadow stack, then deeper than the large
// build's, with shallow calls in between that stay inside both windows.
int main(void)
{
  int total = 0;

  for (int round = 0; round < 2; round++) {
    total += descend(200);
    sink = total;
    total += shallow(40);
    sink = total;
    total += descend(600);
    sink = total;
    total += shallow(40);
    sink = total;
  }
  return 0;
}
