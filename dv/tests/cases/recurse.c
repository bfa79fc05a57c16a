volatile int sink;

__attribute__((noinline)) static int depth(int n)
{
  if (n == 0)
    return 0;
  int r = depth(n - 1);
  __asm__ volatile("" ::: "memory");
  return r + (n & 3);
}

__attribute__((noinline)) static int ping(int n);
__attribute__((noinline)) static int pong(int n);
__attribute__((noinline)) static int pang(int n);

__attribute__((noinline)) static int ping(int n)
{
  if (n <= 0)
    return 1;
  int r = pong(n - 1);
  __asm__ volatile("" ::: "memory");
  return r + 1;
}

__attribute__((noinline)) static int pong(int n)
{
  if (n <= 0)
    return 2;
  int r = pang(n - 1);
  __asm__ volatile("" ::: "memory");
  return r ^ n;
}

__attribute__((noinline)) static int pang(int n)
{
  if (n <= 0)
    return 3;
  int r = ping(n - 1);
  __asm__ volatile("" ::: "memory");
  return r - 1;
}

__attribute__((noinline)) static int fib(int n)
{
  if (n < 2)
    return n;
  return fib(n - 1) + fib(n - 2);
}

int main(void)
{
  int total = 0;

  for (int round = 0; round < 4; round++) {
    total += depth(400);
    sink = total;
  }
  for (int round = 0; round < 2; round++) {
    total += ping(400);
    sink = total;
  }
  total += fib(14);
  sink = total;
  return fib(10) != 55;
}
